// Stream NI testbench on a 2 x 2 mesh

`ifndef TB_AXIS_FLIT_W
`define TB_AXIS_FLIT_W 256
`endif

`ifndef TB_AXIS_SEGMENT_FLITS
`define TB_AXIS_SEGMENT_FLITS 4
`endif

module tb_lnc_axis_ni;
  import lnc_pkg::*;

  localparam int FLIT_W = `TB_AXIS_FLIT_W;
  localparam int SEGMENT_FLITS = `TB_AXIS_SEGMENT_FLITS;
  localparam int MESH_X = 2;
  localparam int MESH_Y = 2;
  localparam int NT = MESH_X * MESH_Y;
  localparam int CHANNELS = 4;
  localparam int MESH_PERIOD_PS = 1876;
  localparam logic [11:0] ADDR_TILE_INFO = 12'h004;
  localparam logic [11:0] ADDR_ROUTE_CFG = 12'h010;
  localparam logic [11:0] ADDR_NI_TIMEOUT = 12'h020;
  localparam logic [11:0] ADDR_STREAM_CFG = 12'h030;
  localparam logic [11:0] ADDR_STREAM_CREDITS = 12'h034;
  localparam logic [11:0] ADDR_STREAM_TIMEOUT = 12'h038;
  localparam logic [11:0] ADDR_DECERR_COUNT = 12'h114;
  localparam logic [11:0] ADDR_TIMEOUT_COUNT = 12'h11C;
  localparam logic [11:0] ADDR_STREAM_STATUS = 12'h200;
  localparam logic [11:0] ADDR_STREAM_SENT = 12'h240;
  localparam logic [11:0] ADDR_STREAM_NOTICES = 12'h280;
  localparam logic [11:0] ADDR_STREAM_SKIPPED = 12'h2C0;
  localparam logic [11:0] ADDR_STREAM_DROPPED = 12'h300;
  localparam logic [11:0] ADDR_CNT_CLEAR = 12'h120;
  localparam logic [11:0] ADDR_CNT_THRESHOLD = 12'h124;
  localparam logic [11:0] ADDR_INT_STATUS = 12'h140;
  localparam logic [31:0] CLEAR_CHANNEL_COUNTERS = 32'h0002_E000;
  localparam logic [31:0] ROUTE_CFG_SHORT = 32'h0001_2608;
  localparam logic [31:0] ROUTE_CFG_NO_DETOUR = 32'h0001_2008;
  localparam int COUNTER_LIMIT_BIT = 3;
  localparam int MAX_MSGS = 4096;
  localparam int CROSSING_MARGIN = 16;
  localparam int SEGMENT_BEATS = SEGMENT_FLITS * ((FLIT_W > 64) ? FLIT_W / 64 - 1 : 1);

  logic clk_mesh = 1'b0;
  logic [NT-1:0] clk_tile = '0;
  logic rst_mesh_n = 1'b0;
  logic [NT-1:0] rst_tile_n = '0;
  longint mesh_cycle = 0;
  longint watchdog = 200000;
  string test;
  string name;
  int seed = 1;
  int messages = 40;
  int min_length = 1;
  int ready_percent = 100;
  int valid_percent = 100;
  bit loss_allowed = 0;
  bit lose_last = 0;
  bit lose_final = 0;
  int lose_count = 1;
  int lose_seq = 5;
  longint late_at = -1;
  logic late_valid = 1'b0;
  lnc_pkg::flit_kind_e late_kind = lnc_pkg::FLIT_BODY;
  logic [FLIT_W-1:0] late_flit = '0;
  int recv_timeout = 0;
  int lost_channel = 2;
  longint lost_at = -1;
  longint closed_at = -1;
  longint gap_start = -1;
  longint gap_length = -1;
  longint skip_at = -1;
  int credit_limit = 0;
  int credit_peak = 0;
  logic [NT-1:0] fuse_tile_dead = '0;
  bit failed = 0;
  bit stall[NT];
  bit cut_channel[NT][CHANNELS];
  longint cut_at = -1;
  longint hold_start = -1;
  longint hold_longest = 0;
  longint hold_longest_at = -1;
  int probes_sent = 0;
  bit watch_channel_wait = 0;
  bit reverse_notices = 0;
  int notices_reversed = 0;
  bit channel_marked = 0;
  int channel_waits = 0;
  int stale_notices = 0;

  logic [NT-1:0][63:0] s_axis_tdata;
  logic [NT-1:0][7:0] s_axis_tkeep;
  logic [NT-1:0] s_axis_tlast;
  logic [NT-1:0][7:0] s_axis_tdest;
  logic [NT-1:0][3:0] s_axis_tid;
  logic [NT-1:0] s_axis_tvalid;
  logic [NT-1:0] s_axis_tready;
  logic [NT-1:0][63:0] m_axis_tdata;
  logic [NT-1:0][7:0] m_axis_tkeep;
  logic [NT-1:0] m_axis_tlast;
  logic [NT-1:0][7:0] m_axis_tdest;
  logic [NT-1:0][3:0] m_axis_tid;
  logic [NT-1:0] m_axis_tuser;
  logic [NT-1:0] m_axis_tvalid;
  logic [NT-1:0] m_axis_tready;
  logic [NT-1:0] s_apb_psel = '0;
  logic [NT-1:0] s_apb_penable = '0;
  logic [NT-1:0] s_apb_pwrite = '0;
  logic [NT-1:0][11:0] s_apb_paddr = '0;
  logic [NT-1:0][31:0] s_apb_pwdata = '0;
  logic [NT-1:0][31:0] s_apb_prdata;
  logic [NT-1:0] s_apb_pready;
  logic [NT-1:0] s_apb_pslverr;
  logic [NT-1:0] irq;

  // Sender plan and receiver state, by tile and channel
  int sent_msgs[NT][CHANNELS];
  int plan_msgs[NT][CHANNELS];
  int expect_msg[NT][NT][CHANNELS];
  int expect_beat[NT][NT][CHANNELS];
  bit gap_seen[NT][NT][CHANNELS];
  int got_msgs[NT][NT][CHANNELS];
  int beats_checked = 0;
  int syncs_sent[NT];
  int segments_injected[NT][16];
  int notices_ejected[NT][16];
  longint first_beat_cycle[NT];
  longint last_beat_cycle[NT];
  longint tile_cycle[NT];
  int beats_at[NT];
  int user_marks = 0;
  int ends_seen = 0;
  int added_beats = 0;
  bit sending_done[NT];
  int tile_resets[NT];

  // Clocks
  always #(MESH_PERIOD_PS / 2) clk_mesh = ~clk_mesh;

  for (genvar t = 0; t < NT; t++) begin : g_clock
    initial begin
      #(211 * t + 90);
      forever #(1250 + 5 * t) clk_tile[t] = ~clk_tile[t];
    end
  end

  // Stop a hung run
  always @(posedge clk_mesh) begin
    mesh_cycle++;
    if (mesh_cycle > watchdog) begin
      $display("FAIL %s: watchdog expired after %0d mesh cycles", name, mesh_cycle);
      $finish;
    end
    if (mesh_cycle % 20000 == 0) begin
      $display("[%0d] progress: %0d beats checked", mesh_cycle, beats_checked);
    end
  end

  lnc_mesh_axis #(
      .MESH_X       (MESH_X),
      .MESH_Y       (MESH_Y),
      .FLIT_W       (FLIT_W),
      .SEGMENT_FLITS(SEGMENT_FLITS)
  ) u_mesh (
      .clk_mesh        (clk_mesh),
      .rst_mesh_n      (rst_mesh_n),
      .clk_tile        (clk_tile),
      .rst_tile_n      (rst_tile_n),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tkeep    (s_axis_tkeep),
      .s_axis_tlast    (s_axis_tlast),
      .s_axis_tdest    (s_axis_tdest),
      .s_axis_tid      (s_axis_tid),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tkeep    (m_axis_tkeep),
      .m_axis_tlast    (m_axis_tlast),
      .m_axis_tdest    (m_axis_tdest),
      .m_axis_tid      (m_axis_tid),
      .m_axis_tuser    (m_axis_tuser),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pready    (s_apb_pready),
      .s_apb_pslverr   (s_apb_pslverr),
      .irq             (irq),
      .fuse_tile_dead  (fuse_tile_dead),
      .fuse_link_dead_h('0),
      .fuse_link_dead_v('0)
  );

  // Message shape, a function of sender, channel and message number
  function automatic int msg_length(int src, int ch, int msg);
    int h;
    h = (src * 7919 + ch * 104729 + msg * 1299709 + seed * 15485863) % 9973;
    if (h < 0) h = -h;
    return min_length + h % 23;
  endfunction

  function automatic logic [63:0] beat_data(int src, int ch, int msg, int beat);
    return {
      16'(msg * 31 + beat * 17 + seed),
      8'(beat ^ msg),
      8'(src * 16 + ch),
      4'(src),
      4'(ch),
      12'(msg),
      12'(beat)
    };
  endfunction

  function automatic logic [7:0] beat_keep(int src, int ch, int msg, int beat);
    if (beat == msg_length(src, ch, msg) - 1) begin
      return 8'hFF >> ((src + ch + msg) % 5);
    end
    return 8'hFF;
  endfunction

  function automatic int dest_of(int src, int ch);
    return (src + ch + 1) % NT;
  endfunction

  function automatic int source_of(int dst, int ch);
    return (dst + 2 * NT - ch - 1) % NT;
  endfunction

  // An XY route that passes through a tile on its way
  function automatic bit crosses(int src, int dst, int tile);
    int sx, sy, dx, dy, tx, ty;
    sx = src % MESH_X;
    sy = src / MESH_X;
    dx = dst % MESH_X;
    dy = dst / MESH_X;
    tx = tile % MESH_X;
    ty = tile / MESH_X;
    if (tile == dst || tile == src) return 0;
    if (ty == sy && ((tx > sx && tx <= dx) || (tx < sx && tx >= dx))) return 1;
    if (tx == dx && ((ty > sy && ty <= dy) || (ty < sy && ty >= dy))) return 1;
    return 0;
  endfunction

  // Register access
  task automatic apb_access(int t, bit write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    @(posedge clk_tile[t]);
    s_apb_psel[t]   <= 1'b1;
    s_apb_pwrite[t] <= write;
    s_apb_paddr[t]  <= addr;
    s_apb_pwdata[t] <= wdata;
    @(posedge clk_tile[t]);
    s_apb_penable[t] <= 1'b1;
    do @(posedge clk_tile[t]); while (!s_apb_pready[t]);
    rdata = s_apb_prdata[t];
    error = s_apb_pslverr[t];
    s_apb_psel[t] <= 1'b0;
    s_apb_penable[t] <= 1'b0;
  endtask

  task automatic apb_write(int t, logic [11:0] addr, logic [31:0] wdata);
    logic [31:0] rdata;
    bit error;
    apb_access(t, 1'b1, addr, wdata, rdata, error);
    if (error) begin
      $display("FAIL %s: APB write 0x%03h on tile %0d refused", name, addr, t);
      failed = 1;
    end
  endtask

  task automatic apb_read(int t, logic [11:0] addr, output logic [31:0] rdata);
    bit error;
    apb_access(t, 1'b0, addr, '0, rdata, error);
    if (error) begin
      $display("FAIL %s: APB read 0x%03h on tile %0d refused", name, addr, t);
      failed = 1;
    end
  endtask

  // Start the plans of every tile
  task automatic send_all_tiles();
    for (int t = 0; t < NT; t++) begin
      automatic int tt = t;
      fork
        send_tile(tt);
      join_none
    end
  endtask

  // Send the plan of one tile, channels interleaved beat by beat
  task automatic send_tile(int t);
    int beat_pos[CHANNELS];
    int ch;
    int left;
    int resets_seen;
    for (int c = 0; c < CHANNELS; c++) beat_pos[c] = 0;
    @(posedge clk_tile[t]);
    resets_seen = tile_resets[t];
    forever begin
      left = 0;
      for (int c = 0; c < CHANNELS; c++) begin
        if (sent_msgs[t][c] < plan_msgs[t][c]) left++;
      end
      if (left == 0) break;
      do ch = $urandom_range(CHANNELS - 1); while (sent_msgs[t][ch] >= plan_msgs[t][ch]);
      while ($urandom_range(
          99
      ) >= valid_percent) begin
        s_axis_tvalid[t] <= 1'b0;
        @(posedge clk_tile[t]);
      end

      // Abandon every message in progress after a reset in an idle gap
      if (tile_resets[t] != resets_seen) begin
        resets_seen = tile_resets[t];
        for (int c = 0; c < CHANNELS; c++) begin
          if (beat_pos[c] != 0) begin
            beat_pos[c] = 0;
            sent_msgs[t][c]++;
          end
        end
        wait (rst_tile_n[t]);
        continue;
      end
      s_axis_tvalid[t] <= 1'b1;
      s_axis_tid[t] <= 4'(ch);
      s_axis_tdest[t] <= 8'({4'(dest_of(t, ch) / MESH_X), 4'(dest_of(t, ch) % MESH_X)});
      s_axis_tdata[t] <= beat_data(t, ch, sent_msgs[t][ch], beat_pos[ch]);
      s_axis_tkeep[t] <= beat_keep(t, ch, sent_msgs[t][ch], beat_pos[ch]);
      s_axis_tlast[t] <= (beat_pos[ch] == msg_length(t, ch, sent_msgs[t][ch]) - 1);
      do @(posedge clk_tile[t]); while (!s_axis_tready[t] && rst_tile_n[t]);

      // Abandon every message in progress when the tile is reset
      if (!s_axis_tready[t]) begin
        s_axis_tvalid[t] <= 1'b0;
        for (int c = 0; c < CHANNELS; c++) begin
          if (beat_pos[c] != 0 || c == ch) begin
            beat_pos[c] = 0;
            sent_msgs[t][c]++;
          end
        end
        wait (rst_tile_n[t]);
        resets_seen = tile_resets[t];
        continue;
      end
      if (beat_pos[ch] == msg_length(t, ch, sent_msgs[t][ch]) - 1) begin
        beat_pos[ch] = 0;
        sent_msgs[t][ch]++;
      end else begin
        beat_pos[ch]++;
      end
    end
    s_axis_tvalid[t] <= 1'b0;
    sending_done[t] = 1;
  endtask

  // Send part of one message, from beat first on
  task automatic send_beats(int t, int ch, int msg, int first, int count);
    @(posedge clk_tile[t]);
    for (int b = first; b < first + count; b++) begin
      s_axis_tvalid[t] <= 1'b1;
      s_axis_tid[t] <= 4'(ch);
      s_axis_tdest[t] <= 8'({4'(dest_of(t, ch) / MESH_X), 4'(dest_of(t, ch) % MESH_X)});
      s_axis_tdata[t] <= beat_data(t, ch, msg, b);
      s_axis_tkeep[t] <= beat_keep(t, ch, msg, b);
      s_axis_tlast[t] <= (b == msg_length(t, ch, msg) - 1);
      do @(posedge clk_tile[t]); while (!s_axis_tready[t]);
    end
    s_axis_tvalid[t] <= 1'b0;
    if (first + count == msg_length(t, ch, msg)) sent_msgs[t][ch]++;
  endtask

  // Send single-beat messages on one channel to a given tile
  // They carry message numbers from 4000 on, so no receiver takes them for
  // planned messages.
  task automatic send_singles(int t, int ch, int dst, int count);
    @(posedge clk_tile[t]);
    for (int m = 0; m < count; m++) begin
      s_axis_tvalid[t] <= 1'b1;
      s_axis_tid[t] <= 4'(ch);
      s_axis_tdest[t] <= 8'({4'(dst / MESH_X), 4'(dst % MESH_X)});
      s_axis_tdata[t] <= beat_data(t, ch, 4000 + m, 0);
      s_axis_tkeep[t] <= 8'hFF;
      s_axis_tlast[t] <= 1'b1;
      do @(posedge clk_tile[t]); while (!s_axis_tready[t]);
    end
    s_axis_tvalid[t] <= 1'b0;
  endtask

  // Kill every link of a tile by holding the receivers' valid low
  // Both ends then lose their heartbeat and declare the link dead. The force
  // is placed on the mesh's net, because Verilator refuses one on a tile input.
  task automatic cut_tile_links(int t);
    $display("[%0d] cutting every link of tile %0d", mesh_cycle, t);
    case (t)
      0: begin
        force u_mesh.link_rx_valid[0][1] = 1'b0;
        force u_mesh.link_rx_valid[0][2] = 1'b0;
        force u_mesh.link_rx_valid[1][3] = 1'b0;
        force u_mesh.link_rx_valid[2][0] = 1'b0;
      end
      3: begin
        force u_mesh.link_rx_valid[3][0] = 1'b0;
        force u_mesh.link_rx_valid[3][3] = 1'b0;
        force u_mesh.link_rx_valid[1][2] = 1'b0;
        force u_mesh.link_rx_valid[2][1] = 1'b0;
      end
      default: begin
        $display("FAIL %s: no link cut for tile %0d", name, t);
        failed = 1;
      end
    endcase
    cut_at = mesh_cycle;
  endtask

  // Kill the link between tiles 0 and 1
  task automatic cut_link_0_1();
    $display("[%0d] cutting the link between tiles 0 and 1", mesh_cycle);
    force u_mesh.link_rx_valid[0][1] = 1'b0;
    force u_mesh.link_rx_valid[1][3] = 1'b0;
    cut_at = mesh_cycle;
  endtask

  // Cut the link between tiles 0 and 1 and keep one of them from detouring
  task automatic cut_without_detour(int t);
    setup_registers(256);
    apb_write(t, ADDR_ROUTE_CFG, ROUTE_CFG_NO_DETOUR);
    cut_link_0_1();
    repeat (200) @(posedge clk_mesh);
  endtask

  // Check the longest hold of s_axis at tile 0
  task automatic check_hold(int bound);
    $display("%s: longest s_axis hold at tile 0 %0d mesh cycles from cycle %0d, bound %0d", name,
             hold_longest, hold_longest_at, bound);
    if (hold_longest > bound) begin
      $display("FAIL %s: tile 0 held s_axis %0d cycles, bound %0d", name, hold_longest, bound);
      failed = 1;
    end
  endtask

  // Check every delivered beat
  task automatic check_beat(int r);
    int src;
    int ch;
    int msg;
    int beat;
    int len;
    logic [63:0] data;
    src  = int'(m_axis_tdest[r][7:4]) * MESH_X + int'(m_axis_tdest[r][3:0]);
    ch   = int'(m_axis_tid[r]);
    data = m_axis_tdata[r];
    if (src >= NT || ch >= CHANNELS || dest_of(src, ch) != r) begin
      $display("FAIL %s: cycle %0d tile %0d got TDEST 0x%02h TID %0d, no such channel", name,
               mesh_cycle, r, m_axis_tdest[r], ch);
      failed = 1;
      return;
    end

    // Added end of a message
    if (m_axis_tkeep[r] == '0 && m_axis_tlast[r]) begin
      added_beats++;
      closed_at = mesh_cycle;
      if (!m_axis_tuser[r] || expect_beat[r][src][ch] == 0 || !loss_allowed) begin
        $display(
            "FAIL %s: cycle %0d tile %0d src %0d ch %0d unexpected end beat at msg %0d beat %0d",
            name, mesh_cycle, r, src, ch, expect_msg[r][src][ch], expect_beat[r][src][ch]);
        failed = 1;
      end
      expect_msg[r][src][ch]++;
      expect_beat[r][src][ch] = 0;
      gap_seen[r][src][ch] = 0;
      return;
    end

    msg  = int'(data[23:12]);
    beat = int'(data[11:0]);
    len  = msg_length(src, ch, msg);
    if (data != beat_data(src, ch, msg, beat) && m_axis_tkeep[r] == 8'hFF) begin
      $display("FAIL %s: cycle %0d tile %0d src %0d ch %0d data %h corrupt", name, mesh_cycle, r,
               src, ch, data);
      failed = 1;
    end
    if (m_axis_tkeep[r] != beat_keep(src, ch, msg, beat)) begin
      $display("FAIL %s: cycle %0d tile %0d src %0d ch %0d msg %0d beat %0d TKEEP %h expected %h",
               name, mesh_cycle, r, src, ch, msg, beat, m_axis_tkeep[r], beat_keep(src, ch, msg,
                                                                                   beat));
      failed = 1;
    end
    if (msg != expect_msg[r][src][ch] || beat != expect_beat[r][src][ch]) begin
      if (!loss_allowed || msg < expect_msg[r][src][ch] ||
          (msg == expect_msg[r][src][ch] && beat < expect_beat[r][src][ch]) ||
          (msg > expect_msg[r][src][ch] && expect_beat[r][src][ch] != 0)) begin
        $display(
            "FAIL %s: cycle %0d tile %0d src %0d ch %0d expected msg %0d beat %0d, seen msg %0d beat %0d",
            name, mesh_cycle, r, src, ch, expect_msg[r][src][ch], expect_beat[r][src][ch], msg,
            beat);
        failed = 1;
      end
      gap_seen[r][src][ch]   = (msg != expect_msg[r][src][ch]) ? (beat != 0) : 1'b1;
      expect_msg[r][src][ch] = msg;
    end
    if (m_axis_tlast[r] != (beat == len - 1)) begin
      $display("FAIL %s: cycle %0d tile %0d src %0d ch %0d msg %0d beat %0d TLAST %0d", name,
               mesh_cycle, r, src, ch, msg, beat, m_axis_tlast[r]);
      failed = 1;
    end
    if (m_axis_tuser[r] != (m_axis_tlast[r] && gap_seen[r][src][ch])) begin
      $display("FAIL %s: cycle %0d tile %0d src %0d ch %0d msg %0d beat %0d TUSER %0d expected %0d",
               name, mesh_cycle, r, src, ch, msg, beat, m_axis_tuser[r],
               m_axis_tlast[r] && gap_seen[r][src][ch]);
      failed = 1;
    end
    if (m_axis_tuser[r]) user_marks++;
    beats_checked++;
    if (m_axis_tlast[r]) begin
      got_msgs[r][src][ch]++;
      expect_msg[r][src][ch] = msg + 1;
      expect_beat[r][src][ch] = 0;
      gap_seen[r][src][ch] = 0;
    end else begin
      expect_beat[r][src][ch] = beat + 1;
    end
  endtask

  for (genvar r = 0; r < NT; r++) begin : g_sink
    // Partly received messages are discarded by a tile reset
    always @(negedge rst_tile_n[r]) begin
      tile_resets[r]++;
      for (int s = 0; s < NT; s++) begin
        for (int c = 0; c < CHANNELS; c++) begin
          if (expect_beat[r][s][c] != 0) begin
            expect_msg[r][s][c]++;
          end
          expect_beat[r][s][c] = 0;
          gap_seen[r][s][c] = 0;
        end
      end
    end

    always @(posedge clk_tile[r]) begin
      tile_cycle[r]++;
      m_axis_tready[r] <= !stall[r] && ($urandom_range(99) < ready_percent);
      if (m_axis_tvalid[r] && m_axis_tready[r]) begin
        if (beats_at[r] == 0) first_beat_cycle[r] = tile_cycle[r];
        last_beat_cycle[r] = tile_cycle[r];
        beats_at[r]++;
        check_beat(r);
      end
    end
  end

  // Report notices and skips as they happen
  for (genvar y = 0; y < MESH_Y; y++) begin : g_watch_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_watch_column
      always @(posedge clk_mesh) begin
        if (u_mesh.g_row[y].g_column[x].u_tile.u_ni.u_mesh.u_send.notice_ok) begin
          $display("[%0d] tile %0d: notice resp %0d for channel %0d", mesh_cycle, y * MESH_X + x,
                   u_mesh.g_row[y].g_column[x].u_tile.u_ni.u_mesh.u_send.notice_resp,
                   u_mesh.g_row[y].g_column[x].u_tile.u_ni.u_mesh.u_send.notice_channel);
        end
        if (u_mesh.g_row[y].g_column[x].u_tile.u_ni.u_mesh.u_send.sync_valid &&
            u_mesh.g_row[y].g_column[x].u_tile.u_ni.u_mesh.u_send.sync_ready) begin
          syncs_sent[y*MESH_X+x]++;
        end
        if (u_mesh.g_row[y].g_column[x].u_tile.u_core.router_events.probe.decerr_notice != '0) begin
          $display("[%0d] router %0d: sent %0d DECERR notices", mesh_cycle, y * MESH_X + x,
                   u_mesh.g_row[y].g_column[x].u_tile.u_core.router_events.probe.decerr_notice);
        end
        if (u_mesh.g_row[y].g_column[x].u_tile.u_ni.u_mesh.u_recv.skip != '0) begin
          $display("[%0d] tile %0d: skipped a segment, channels %b", mesh_cycle, y * MESH_X + x,
                   u_mesh.g_row[y].g_column[x].u_tile.u_ni.u_mesh.u_recv.skip);
        end
      end
    end
  end

  // Count stream segments at injection and stream notices at ejection
  for (genvar y = 0; y < MESH_Y; y++) begin : g_count_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_count_column
      always @(posedge clk_mesh) begin
        lnc_pkg::head_t head;
        head = lnc_pkg::head_t'(u_mesh.g_row[y].g_column[x].u_tile.inject.data[63:0]);
        if (u_mesh.g_row[y].g_column[x].u_tile.inject.valid &&
            u_mesh.g_row[y].g_column[x].u_tile.inject.sb.kind[0] &&
            head.ptype == lnc_pkg::PKT_DATA && head.msg == lnc_pkg::MSG_STREAM_DATA) begin
          segments_injected[y*MESH_X+x][head.ret.tag[3:0]]++;
        end
        head = lnc_pkg::head_t'(u_mesh.g_row[y].g_column[x].u_tile.eject.data[63:0]);
        if (u_mesh.g_row[y].g_column[x].u_tile.eject.valid &&
            u_mesh.g_row[y].g_column[x].u_tile.eject.sb.kind[0] &&
            head.ptype == lnc_pkg::PKT_NOTICE &&
            (head.msg == lnc_pkg::MSG_STREAM_DATA || head.msg == lnc_pkg::MSG_STREAM_SYNC)) begin
          notices_ejected[y*MESH_X+x][head.ret.tag[3:0]]++;
        end
      end
    end
  end

  // Hand stream notices to each sender in reverse order
  // Notices that reach a sender within a window of 64 cycles are held and
  // then handed on last first, so the notice of a later segment overtakes
  // the notice of the segment before it.
  typedef struct packed {
    logic [3:0] channel;
    logic [3:0] epoch;
    logic [3:0] gen;
    logic [2:0] slot;
    logic sync;
    lnc_pkg::resp_e resp;
  } notice_t;

  for (genvar y = 0; y < MESH_Y; y++) begin : g_reverse_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_reverse_column
      notice_t held[$];
      notice_t out_notice = '0;
      logic out_valid = 1'b0;
      longint window_end = -1;

      initial begin
        wait (mesh_cycle > 0);
        if (reverse_notices) begin
          force u_mesh.g_row[y].g_column[x].u_tile.u_ni.u_mesh.u_send.notice_valid = out_valid;
          force u_mesh.g_row[y].g_column[x].u_tile.u_ni.u_mesh.u_send.notice_channel =
              out_notice.channel;
          force u_mesh.g_row[y].g_column[x].u_tile.u_ni.u_mesh.u_send.notice_epoch =
              out_notice.epoch;
          force u_mesh.g_row[y].g_column[x].u_tile.u_ni.u_mesh.u_send.notice_gen = out_notice.gen;
          force u_mesh.g_row[y].g_column[x].u_tile.u_ni.u_mesh.u_send.notice_slot = out_notice.slot;
          force u_mesh.g_row[y].g_column[x].u_tile.u_ni.u_mesh.u_send.notice_sync = out_notice.sync;
          force u_mesh.g_row[y].g_column[x].u_tile.u_ni.u_mesh.u_send.notice_resp = out_notice.resp;
        end
      end

      // Collect the notices of a window, then hand them on one per cycle
      always @(posedge clk_mesh) begin
        lnc_pkg::head_t head;
        head = u_mesh.g_row[y].g_column[x].u_tile.u_ni.u_mesh.back_head;
        if (reverse_notices && u_mesh.g_row[y].g_column[x].u_tile.u_ni.u_mesh.notice_in_valid) begin
          notice_t notice;
          notice.channel = head.ret.tag[3:0];
          notice.epoch = head.ret.epoch;
          notice.gen = lnc_axis_ni_pkg::head_generation(head);
          notice.slot = {head.ret.write, head.ret.tag[5:4]};
          notice.sync = (head.msg == lnc_pkg::MSG_STREAM_SYNC);
          notice.resp = head.resp;
          if (held.size() == 0) window_end = mesh_cycle + 64;
          held.push_back(notice);
        end
        out_valid <= 1'b0;
        if (held.size() != 0 && mesh_cycle >= window_end) begin
          if (held.size() > 1) notices_reversed++;
          out_notice <= held.pop_back();
          out_valid  <= 1'b1;
          window_end = mesh_cycle;
        end
      end
    end
  end

  // Compare the channel counters of a tile with the counts seen
  // A negative channel lets skips fall on any channel, and their sum must
  // then equal the tile's CNT_TIMEOUT.
  task automatic check_channel_counters(int t, int skipped_channel, int skipped);
    logic [31:0] sent;
    logic [31:0] notices;
    logic [31:0] skips;
    logic [31:0] timeouts;
    int skip_total;
    skip_total = 0;
    for (int c = 0; c < 16; c++) begin
      apb_read(t, ADDR_STREAM_SENT + 12'(4 * c), sent);
      apb_read(t, ADDR_STREAM_NOTICES + 12'(4 * c), notices);

      // Read the notice count again while a notice is still on its way to it
      // An unreachable channel keeps probing its route with syncs, so a notice
      // can be ejected while the counters are read, and the register sees it
      // only after the tile crossing.
      for (int retry = 0; retry < 8 && notices != 32'(notices_ejected[t][c]); retry++) begin
        repeat (64) @(posedge clk_mesh);
        apb_read(t, ADDR_STREAM_NOTICES + 12'(4 * c), notices);
      end
      apb_read(t, ADDR_STREAM_SKIPPED + 12'(4 * c), skips);
      if (sent != 0 || notices != 0 || skips != 0) begin
        $display("%s: tile %0d channel %0d: %0d sent, %0d notices, %0d skipped", name, t, c, sent,
                 notices, skips);
      end
      skip_total += int'(skips);
      if (skipped_channel < 0) begin
        skips = 0;
      end
      if (sent != 32'(segments_injected[t][c]) || notices != 32'(notices_ejected[t][c]) ||
          skips != ((c == skipped_channel) ? 32'(skipped) : 32'd0)) begin
        $display("FAIL %s: tile %0d channel %0d counters %0d %0d %0d, expected %0d %0d %0d", name,
                 t, c, sent, notices, skips, segments_injected[t][c], notices_ejected[t][c],
                 (c == skipped_channel) ? skipped : 0);
        failed = 1;
      end
    end
    if (skipped_channel < 0) begin
      apb_read(t, ADDR_TIMEOUT_COUNT, timeouts);
      if (32'(skip_total) != timeouts) begin
        $display("FAIL %s: tile %0d channels skipped %0d segments, CNT_TIMEOUT is %0d", name, t,
                 skip_total, timeouts);
        failed = 1;
      end
    end
  endtask

  // Tell whether a live channel still owes planned messages
  function automatic bit channel_short(int t, int c);
    return !fuse_tile_dead[t] && !fuse_tile_dead[dest_of(t, c)] && !cut_channel[t][c] &&
        expect_msg[dest_of(t, c)][t][c] < plan_msgs[t][c];
  endfunction

  // Check that every planned message has arrived
  function automatic bit all_delivered();
    for (int t = 0; t < NT; t++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (channel_short(t, c)) return 0;
      end
    end
    return 1;
  endfunction

  // Wait until every planned message has arrived, or a limit
  task automatic wait_delivered(longint limit);
    do @(posedge clk_mesh); while (!all_delivered() && mesh_cycle < limit);
  endtask

  // Shorten the drain bound and set the sync period on every tile
  task automatic setup_registers(int ni_timeout);
    for (int t = 0; t < NT; t++) begin
      apb_write(t, ADDR_ROUTE_CFG, 32'h0001_2608);
      apb_write(t, ADDR_NI_TIMEOUT, 32'(ni_timeout));
    end
  endtask

  // Credits return after the last beat has left the receiver, so give the
  // last credit packets time to arrive before the check.
  task automatic check_credits_home();
    logic [31:0] value;
    repeat (100) @(posedge clk_mesh);
    for (int t = 0; t < NT; t++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        apb_read(t, ADDR_STREAM_STATUS + 12'(4 * c), value);
        if (value[12:8] != 5'd4) begin
          $display("FAIL %s: tile %0d channel %0d holds %0d credits at the end, expected 4", name,
                   t, c, value[12:8]);
          failed = 1;
        end
      end
    end
  endtask

  // Lose segments at a receiver by poisoning them as they are written
  // The first segment that matches is lost, and lose_count - 1 segments of
  // its channel after it.
  task automatic lose_segment(int r, int seq);
    int left;
    left = lose_count;
    wait (mesh_cycle > 0);
    forever begin
      @(posedge clk_mesh);
      if (r == 3 && u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.hdr_data_ok &&
          ((left < lose_count) ? 1'b1 :
           lose_final ? (u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.hdr_chunk.last &&
                         !u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.hdr_chunk.first &&
                         ends_seen == plan_msgs[source_of(3, lost_channel)][lost_channel] - 1) :
           lose_last ? (u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.hdr_chunk.last &&
                        !u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.hdr_chunk.first &&
                        u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.hdr_chunk.seq >=
                        8'(seq)) :
           (u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.hdr_chunk.seq == 8'(seq))) &&
          u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.hdr_ch == 2'(lost_channel)) begin
        @(negedge clk_mesh);
        force u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.wr_poison = 1'b1;
        if (left == lose_count) lost_at = mesh_cycle;
        $display("[%0d] poisoning segment %0d of channel %0d at tile 3", mesh_cycle,
                 u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.wr_seq, lost_channel);
        wait (u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.parse == 3'd0);
        @(negedge clk_mesh);
        release u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.wr_poison;
        left--;
        if (left == 0) break;
        continue;
      end
      if (u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.hdr_data_ok &&
          u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.hdr_chunk.last &&
          u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.hdr_ch == 2'(lost_channel)) begin
        ends_seen++;
      end
    end
  endtask

  // Hold one segment back at tile 3 and offer it again late
  // The segment is poisoned on its way in and its flits are kept. Once the
  // receiver waits for it, the copy is offered between two packets while the
  // ejection holds its own flits, and its tail is held back to the cycle in
  // which the receiver skips its number.
  task automatic offer_late(int seq);
    lnc_pkg::flit_kind_e kinds[$];
    logic [FLIT_W-1:0] flits[$];
    lnc_pkg::flit_kind_e last_kind;
    logic [FLIT_W-1:0] last_flit;
    wait (mesh_cycle > 0);

    // Keep the flits of the segment as the receiver takes them
    forever begin
      @(negedge clk_mesh);
      if (u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.hdr_data_ok &&
          u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.hdr_ch == 2'(lost_channel) &&
          u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.hdr_chunk.seq == 8'(seq)) begin
        break;
      end
      if (u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.in_valid &&
          u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.in_ready) begin
        last_kind = u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.in_kind;
        last_flit = u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.in_data;
      end
    end
    if (FLIT_W == 64) begin
      kinds.push_back(last_kind);
      flits.push_back(last_flit);
    end
    forever begin
      kinds.push_back(u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.in_kind);
      flits.push_back(u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.in_data);
      if (lnc_ni_pkg::is_tail(kinds[$])) break;
      do begin
        @(negedge clk_mesh);
        force u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.wr_poison = 1'b1;
      end while (!(u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.in_valid &&
                   u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.in_ready));
    end
    lost_at = mesh_cycle;
    $display("[%0d] tile 3 poisoned segment %0d of channel %0d and kept its %0d flits",
             mesh_cycle, seq, lost_channel, flits.size());
    @(negedge clk_mesh);
    release u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.wr_poison;

    // Offer the copy between packets shortly before the skip is due
    // The ejection is held only for these cycles, so that the other channels
    // see no delay that their receive timeout could take for a loss.
    do @(negedge clk_mesh);
    while (!(u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.gap[lost_channel] &&
             int'(u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.timer[lost_channel]) +
             flits.size() + 16 >= int'(u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.timeout) &&
             u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.parse == 3'd0));
    $display("[%0d] tile 3 waits for segment %0d, offering the copy", mesh_cycle, seq);
    force u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_eject.out_ready = 2'b10;
    force u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.in_poison = 1'b0;
    force u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.in_valid = late_valid;
    force u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.in_kind = late_kind;
    force u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.in_data = late_flit;
    for (int f = 0; f < flits.size() - 1; f++) begin
      late_valid = 1'b1;
      late_kind  = kinds[f];
      late_flit  = flits[f];
      #1;
      if (!u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.in_ready) begin
        $display("FAIL %s: tile 3 refused flit %0d of the late copy", name, f);
        failed = 1;
      end
      @(negedge clk_mesh);
    end

    // Offer the tail in the cycle of the skip
    late_valid = 1'b0;
    late_kind  = kinds[$];
    late_flit  = flits[$];
    do @(negedge clk_mesh);
    while (!u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.skip[lost_channel]);
    late_valid = 1'b1;
    #1;
    late_at = mesh_cycle;
    $display("[%0d] tile 3 takes the tail of segment %0d as it skips %0d, seg_done %0d", mesh_cycle,
             seq, u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.head_seq[lost_channel],
             u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.seg_done);
    if (!u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.seg_done ||
        u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.head_seq[lost_channel] != 8'(seq)) begin
      $display("FAIL %s: the late tail missed the skip of its own number", name);
      failed = 1;
    end
    @(negedge clk_mesh);
    late_valid = 1'b0;
    release u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.in_valid;
    release u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.in_kind;
    release u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.in_data;
    release u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.in_poison;
    release u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_eject.out_ready;
  endtask

  // Time the gap of the lost channel at tile 3, from its start to the skip
  always @(posedge clk_mesh) begin
    if (!u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.gap[lost_channel]) begin
      gap_start = -1;
    end else if (gap_start < 0) begin
      gap_start = mesh_cycle;
    end
    if (u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.skip[lost_channel] &&
        gap_length < 0) begin
      gap_length = mesh_cycle - gap_start;
      skip_at = mesh_cycle;
    end
  end

  // Track the segments tile 0 has out against its credit register
  always @(posedge clk_mesh) begin
    if (credit_limit > 0) begin
      for (int c = 0; c < CHANNELS; c++) begin
        int out;
        out = int'(8'(u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.u_send.seq[c] -
                      u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.u_send.acked[c]));
        if (u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.u_send.open &&
            u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.u_send.open_ch == 2'(c)) begin
          out--;
        end
        if (out > credit_peak) credit_peak = out;
        if (out > credit_limit) begin
          $display("FAIL %s: cycle %0d tile 0 channel %0d has %0d segments out with %0d credits",
                   name, mesh_cycle, c, out, credit_limit);
          failed = 1;
        end
      end
    end
  end

  initial begin
    longint start_cycle;
    logic [31:0] value;
    if (!$value$plusargs("test=%s", test)) test = "smoke";
    if (!$value$plusargs("name=%s", name)) name = {"axis_", test};
    if (!$value$plusargs("shape=%d", seed)) seed = int'($urandom_range(1 << 20));
    void'($value$plusargs("messages=%d", messages));
    void'($value$plusargs("min_length=%d", min_length));
    lose_last = $test$plusargs("lose_last");
    lose_final = $test$plusargs("lose_final");
    void'($value$plusargs("lose_count=%d", lose_count));
    void'($value$plusargs("lose_seq=%d", lose_seq));
    reverse_notices = $test$plusargs("reverse_notices");
    void'($value$plusargs("recv_timeout=%d", recv_timeout));
    void'($value$plusargs("lost_channel=%d", lost_channel));
    void'($value$plusargs("watchdog=%d", watchdog));
    s_axis_tvalid = '0;
    m_axis_tready = '0;
    for (int t = 0; t < NT; t++) begin
      sending_done[t] = 0;
      stall[t] = 0;
      tile_cycle[t] = 0;
      syncs_sent[t] = 0;
      beats_at[t] = 0;
      tile_resets[t] = 0;
      for (int c = 0; c < CHANNELS; c++) begin
        sent_msgs[t][c]   = 0;
        plan_msgs[t][c]   = messages;
        cut_channel[t][c] = 0;
        for (int s = 0; s < NT; s++) begin
          expect_msg[t][s][c] = 0;
          expect_beat[t][s][c] = 0;
          gap_seen[t][s][c] = 0;
          got_msgs[t][s][c] = 0;
        end
      end
    end
    $display("%s: message shape %0d, %0d messages per channel, FLIT_W %0d", name, seed, messages,
             FLIT_W);

    if (test == "decerr" || test == "dest_move") begin
      fuse_tile_dead[NT-1] = 1'b1;
      if ($test$plusargs("no_detour")) begin
        for (int t = 0; t < NT; t++) begin
          for (int c = 0; c < CHANNELS; c++) begin
            if (crosses(t, dest_of(t, c), NT - 1)) begin
              plan_msgs[t][c] = 0;
              $display("%s: tile %0d channel %0d idle, its route passes the dead tile", name, t, c);
            end
          end
        end
      end
    end
    repeat (20) @(posedge clk_mesh);
    rst_mesh_n <= 1'b1;
    rst_tile_n <= '1;
    repeat (20) @(posedge clk_mesh);

    case (test)
      "smoke": begin
        setup_registers(4096);
        send_all_tiles();
        wait_delivered(watchdog - 1000);
        check_credits_home();
      end
      "backpressure": begin
        ready_percent = 30;
        valid_percent = 60;
        setup_registers(4096);
        apb_write(0, ADDR_STREAM_CFG, 32'd2);
        send_all_tiles();
        wait_delivered(watchdog - 1000);
        check_credits_home();
      end
      "lost_segment": begin
        loss_allowed = 1;
        setup_registers(256);
        for (int t = 0; t < NT; t++) begin
          apb_write(t, ADDR_STREAM_TIMEOUT, 32'(recv_timeout));
        end
        fork
          lose_segment(3, lose_seq);
        join_none
        send_all_tiles();
        wait_delivered(watchdog - 1000);
        apb_read(3, ADDR_TIMEOUT_COUNT, value);
        $display("%s: CNT_TIMEOUT of tile 3 is %0d, %0d TUSER marks, %0d added beats", name, value,
                 user_marks, added_beats);
        if (value != 32'(lose_count) || user_marks + added_beats == 0) begin
          $display("FAIL %s: expected %0d skipped segments with a mark, seen %0d and %0d", name,
                   lose_count, value, user_marks + added_beats);
          failed = 1;
        end

        // A message whose end was lost with the start of the next one ends
        // before the next one's surviving beats
        if (lose_count > 1 && lose_last && (added_beats != 1 || user_marks != 1)) begin
          $display("FAIL %s: expected one added beat and one TUSER mark, seen %0d and %0d", name,
                   added_beats, user_marks);
          failed = 1;
        end
        check_channel_counters(3, lost_channel, lose_count);
        check_credits_home();

        // Check that tile 3 dropped nothing, a poisoned segment being skipped
        for (int c = 0; c < CHANNELS; c++) begin
          apb_read(3, ADDR_STREAM_DROPPED + 12'(4 * c), value);
          if (value != 0) begin
            $display("FAIL %s: tile 3 channel %0d dropped %0d segments, expected none", name, c,
                     value);
            failed = 1;
          end
        end

        // Check that every message kept its TLAST when none fits one segment
        // One lost segment that ends no message then takes no message whole,
        // also when it starts the channel's first message after the reset.
        if (lose_count == 1 && !lose_last && !lose_final && min_length > SEGMENT_BEATS) begin
          int src;
          src = source_of(3, lost_channel);
          $display("%s: channel %0d from tile %0d ended %0d of %0d messages on m_axis", name,
                   lost_channel, src, got_msgs[3][src][lost_channel], plan_msgs[src][lost_channel]);
          if (got_msgs[3][src][lost_channel] != plan_msgs[src][lost_channel]) begin
            $display("FAIL %s: expected every message of channel %0d to end with its TLAST", name,
                     lost_channel);
            failed = 1;
          end
        end

        // A message whose last segment was lost ends with no later message
        if (lose_final) begin
          int bound;
          int timeout;
          timeout = (recv_timeout != 0) ? recv_timeout :
              int'(u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.drain_bound);
          bound = 256 + int'(u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.drain_bound) + timeout;
          $display(
              "%s: segment lost at cycle %0d, message ended at %0d, gap of %0d cycles, bound %0d",
              name, lost_at, closed_at, gap_length, bound);
          if (lost_at < 0 || closed_at < lost_at || added_beats != 1) begin
            $display("FAIL %s: the final message was not ended by an added beat", name);
            failed = 1;
          end else if (closed_at - lost_at > longint'(bound)) begin
            $display("FAIL %s: the final message ended %0d cycles after the loss, bound %0d", name,
                     closed_at - lost_at, bound);
            failed = 1;
          end
          if (gap_length < timeout || gap_length > timeout + 2) begin
            $display("FAIL %s: the gap lasted %0d cycles, receive timeout %0d", name, gap_length,
                     timeout);
            failed = 1;
          end
        end
      end
      "late_segment": begin
        logic [31:0] dropped;
        logic [31:0] skipped;
        loss_allowed = 1;
        setup_registers(256);
        for (int t = 0; t < NT; t++) begin
          apb_write(t, ADDR_STREAM_TIMEOUT, 32'(recv_timeout));
        end
        fork
          offer_late(5);
        join_none
        send_all_tiles();
        wait_delivered(watchdog - 1000);
        repeat (100) @(posedge clk_mesh);

        // The late copy is dropped and counted, the segment skipped once
        apb_read(3, ADDR_STREAM_DROPPED + 12'(4 * lost_channel), dropped);
        apb_read(3, ADDR_STREAM_SKIPPED + 12'(4 * lost_channel), skipped);
        $display("%s: late tail at cycle %0d, tile 3 channel %0d skipped %0d, dropped %0d", name,
                 late_at, lost_channel, skipped, dropped);
        if (late_at < 0 || skipped != 1 || dropped != 1) begin
          $display("FAIL %s: expected the late segment skipped once and dropped once", name);
          failed = 1;
        end
        check_channel_counters(3, lost_channel, 1);
        check_credits_home();
      end
      "lost_credit": begin
        setup_registers(128);
        send_all_tiles();
        repeat (300) @(posedge clk_mesh);
        $display("[%0d] dropping every credit packet at tile 0 for 2000 cycles", mesh_cycle);
        force u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.credit_in_valid = 1'b0;
        repeat (2000) @(posedge clk_mesh);
        release u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.credit_in_valid;
        wait_delivered(watchdog - 1000);
        $display("%s: tile 0 sent %0d syncs", name, syncs_sent[0]);
        if (syncs_sent[0] == 0) begin
          $display("FAIL %s: no sync was sent while credits were lost", name);
          failed = 1;
        end
        check_credits_home();
      end
      "tile_reset": begin
        loss_allowed = 1;
        setup_registers(256);
        send_all_tiles();
        repeat (400) @(posedge clk_mesh);
        $display("[%0d] resetting tile 0 in mid-message", mesh_cycle);
        @(posedge clk_tile[0]);
        rst_tile_n[0] <= 1'b0;
        repeat (10) @(posedge clk_tile[0]);
        rst_tile_n[0] <= 1'b1;
        wait_delivered(watchdog - 1000);
        check_credits_home();
      end
      "mesh_reset": begin
        loss_allowed  = 1;
        ready_percent = 50;
        setup_registers(256);
        send_all_tiles();
        repeat (400) @(posedge clk_mesh);
        $display("[%0d] resetting the mesh in mid-message", mesh_cycle);
        rst_mesh_n <= 1'b0;
        repeat (30) @(posedge clk_mesh);
        rst_mesh_n <= 1'b1;
        repeat (40) @(posedge clk_mesh);
        $display("[%0d] mesh back, setting the registers again", mesh_cycle);
        setup_registers(256);
        wait_delivered(watchdog - 1000);
        $display("%s: %0d added beats closed messages cut by the reset", name, added_beats);
        if (added_beats == 0) begin
          $display("FAIL %s: no message was cut on m_axis, the reset missed the traffic", name);
          failed = 1;
        end
        check_credits_home();
      end
      "registers": begin
        apb_read(0, ADDR_TILE_INFO, value);
        if (!value[16]) begin
          $display("FAIL %s: TILE_INFO.STREAM is 0", name);
          failed = 1;
        end
        apb_read(0, ADDR_STREAM_CFG, value);
        if (value != 32'(SEGMENT_FLITS)) begin
          $display("FAIL %s: STREAM_CFG reset %0d, expected %0d", name, value, SEGMENT_FLITS);
          failed = 1;
        end
        for (int v = 0; v < 3; v++) begin
          logic [31:0] wdata;
          bit error;
          wdata = (v == 0) ? 32'd0 : (v == 1) ? 32'(SEGMENT_FLITS + 1) : 32'h0000_0020;
          apb_access(0, 1'b1, ADDR_STREAM_CFG, wdata, value, error);
          apb_read(0, ADDR_STREAM_CFG, value);
          $display("%s: STREAM_CFG write %h: PSLVERR %0d, reads %0d", name, wdata, error, value);
          if (!error || value != 32'(SEGMENT_FLITS)) begin
            $display("FAIL %s: STREAM_CFG write %h not refused", name, wdata);
            failed = 1;
          end
        end
        apb_write(0, ADDR_STREAM_CFG, 32'd1);
        apb_read(0, ADDR_STREAM_CFG, value);
        if (value != 32'd1) begin
          $display("FAIL %s: STREAM_CFG reads %0d after writing 1", name, value);
          failed = 1;
        end

        // Check the credit and receive timeout registers
        apb_read(0, ADDR_STREAM_CREDITS, value);
        if (value != 32'd4) begin
          $display("FAIL %s: STREAM_CREDITS reset %0d, expected 4", name, value);
          failed = 1;
        end
        apb_read(0, ADDR_STREAM_TIMEOUT, value);
        if (value != 32'd0) begin
          $display("FAIL %s: STREAM_TIMEOUT reset %0d, expected 0", name, value);
          failed = 1;
        end
        for (int v = 0; v < 3; v++) begin
          logic [31:0] wdata;
          bit error;
          wdata = (v == 0) ? 32'd0 : (v == 1) ? 32'd5 : 32'h0000_0020;
          apb_access(0, 1'b1, ADDR_STREAM_CREDITS, wdata, value, error);
          apb_read(0, ADDR_STREAM_CREDITS, value);
          $display("%s: STREAM_CREDITS write %h: PSLVERR %0d, reads %0d", name, wdata, error,
                   value);
          if (!error || value != 32'd4) begin
            $display("FAIL %s: STREAM_CREDITS write %h not refused", name, wdata);
            failed = 1;
          end
        end
        apb_write(0, ADDR_STREAM_TIMEOUT, 32'hFFFF_1234);
        apb_read(0, ADDR_STREAM_TIMEOUT, value);
        if (value != 32'h0000_1234) begin
          $display("FAIL %s: STREAM_TIMEOUT reads %h after writing FFFF1234", name, value);
          failed = 1;
        end
        apb_write(0, ADDR_STREAM_TIMEOUT, 32'd0);
        for (int c = 0; c < 16; c++) begin
          apb_read(1, ADDR_STREAM_STATUS + 12'(4 * c), value);
          if (value != ((c < CHANNELS) ? 32'h0000_0400 : 32'h0)) begin
            $display("FAIL %s: STREAM_STATUS%0d of an idle tile is %h", name, c, value);
            failed = 1;
          end
        end

        // Run traffic with one-unit segments and one credit from tile 0
        setup_registers(4096);
        apb_write(0, ADDR_STREAM_CFG, 32'd1);
        apb_write(0, ADDR_STREAM_CREDITS, 32'd1);
        apb_write(0, ADDR_CNT_THRESHOLD, 32'd5);
        credit_limit = 1;
        send_all_tiles();
        wait_delivered(watchdog - 1000);
        repeat (500) @(posedge clk_mesh);
        apb_read(0, ADDR_STREAM_STATUS, value);
        $display("%s: tile 0 had at most %0d segments out with 1 credit, STREAM_STATUS0 %h", name,
                 credit_peak, value);
        if (credit_peak != 1 || value[12:8] != 5'd1) begin
          $display("FAIL %s: tile 0 peak %0d segments out, %0d credits held, expected 1 and 1",
                   name, credit_peak, value[12:8]);
          failed = 1;
        end

        // Raise the credits between messages and send again from tile 0
        apb_write(0, ADDR_STREAM_CREDITS, 32'd3);
        credit_limit = 3;
        credit_peak  = 0;
        for (int c = 0; c < CHANNELS; c++) begin
          plan_msgs[0][c] += messages;
        end
        send_tile(0);
        wait_delivered(watchdog - 1000);
        repeat (500) @(posedge clk_mesh);
        $display("%s: tile 0 had at most %0d segments out with 3 credits", name, credit_peak);
        if (credit_peak < 2 || credit_peak > 3) begin
          $display("FAIL %s: tile 0 peak %0d segments out with 3 credits", name, credit_peak);
          failed = 1;
        end
        apb_write(0, ADDR_STREAM_CREDITS, 32'd4);
        credit_limit = 4;
        repeat (100) @(posedge clk_mesh);
        apb_read(1, ADDR_STREAM_STATUS, value);
        $display("%s: STREAM_STATUS0 of tile 1 after traffic %h", name, value);
        if (value[12:8] != 5'd4 || value[31:24] == 8'd0 || value[23:16] == 8'd0) begin
          $display("FAIL %s: STREAM_STATUS0 of tile 1 is %h after traffic", name, value);
          failed = 1;
        end
        check_credits_home();

        // Check the channel counters, the limit they raise, and their clear
        for (int t = 0; t < NT; t++) begin
          check_channel_counters(t, 0, 0);
        end
        apb_read(0, ADDR_INT_STATUS, value);
        $display("%s: INT_STATUS of tile 0 is %h with CNT_THRESHOLD 5", name, value);
        if (!value[COUNTER_LIMIT_BIT]) begin
          $display("FAIL %s: channel counters above 5 did not raise COUNTER_LIMIT", name);
          failed = 1;
        end
        apb_read(1, ADDR_INT_STATUS, value);
        if (value[COUNTER_LIMIT_BIT]) begin
          $display("FAIL %s: tile 1 raised COUNTER_LIMIT at the reset threshold", name);
          failed = 1;
        end
        apb_write(0, ADDR_CNT_CLEAR, CLEAR_CHANNEL_COUNTERS);
        for (int c = 0; c < 16; c++) begin
          segments_injected[0][c] = 0;
        end
        check_channel_counters(0, 0, 0);
      end
      "throughput": begin
        setup_registers(4096);
        for (int t = 0; t < NT; t++) begin
          for (int c = 0; c < CHANNELS; c++) begin
            if (t != 0 || c != 0) plan_msgs[t][c] = 0;
          end
        end
        fork
          send_tile(0);
        join_none
        wait_delivered(watchdog - 1000);
        $display(
            "%s: %0d beats from tile 0 channel 0 to tile 1 in %0d tile cycles, %0d beats per 100 cycles",
            name, beats_at[1], last_beat_cycle[1] - first_beat_cycle[1] + 1,
            100 * beats_at[1] / (last_beat_cycle[1] - first_beat_cycle[1] + 1));
      end
      "decerr": begin
        for (int t = 0; t < NT; t++) begin
          apb_write(t, ADDR_NI_TIMEOUT, 32'd256);
        end
        send_all_tiles();
        wait_delivered(60000);
        for (int t = 0; t < NT; t++) begin
          wait (sending_done[t]);
        end
        repeat (2000) @(posedge clk_mesh);
        if (reverse_notices) begin
          $display("%s: %0d notices handed to their senders out of order", name, notices_reversed);
          if (notices_reversed == 0) begin
            $display("FAIL %s: no notice was reordered", name);
            failed = 1;
          end
        end
        for (int t = 0; t < NT; t++) begin
          int expected;
          expected = 0;
          for (int c = 0; c < CHANNELS; c++) begin
            if (fuse_tile_dead[t] || fuse_tile_dead[dest_of(t, c)]) expected += plan_msgs[t][c];
          end
          apb_read(t, ADDR_DECERR_COUNT, value);
          $display("%s: CNT_DECERR of tile %0d is %0d, expected %0d", name, t, value, expected);
          if (value != 32'(expected)) begin
            $display("FAIL %s: tile %0d CNT_DECERR %0d, expected %0d", name, t, value, expected);
            failed = 1;
          end
          check_channel_counters(t, -1, 0);
        end
      end
      "cut_open": begin
        int length;
        int half;
        int bound;
        int timeout;
        longint wait_until;
        logic [31:0] status;
        loss_allowed = 1;
        setup_registers(256);
        for (int t = 0; t < NT; t++) begin
          for (int c = 0; c < CHANNELS; c++) plan_msgs[t][c] = 0;
        end
        plan_msgs[0][2] = 1;
        length = msg_length(0, 2, 0);
        half = length / 2;

        // Half a message reaches tile 3, then its last routes are cut
        send_beats(0, 2, 0, 0, half);
        wait_until = mesh_cycle + 2000;
        while (beats_at[3] < half && mesh_cycle < wait_until) @(posedge clk_mesh);
        $display("[%0d] tile 3 took %0d of %0d beats before the cut", mesh_cycle, beats_at[3],
                 length);
        if (beats_at[3] != half) begin
          $display("FAIL %s: tile 3 took %0d beats, expected %0d", name, beats_at[3], half);
          failed = 1;
        end
        cut_tile_links(3);

        // The source sends the rest of the message, or stops
        if (!$test$plusargs("stop_after_cut")) begin
          repeat (100) @(posedge clk_mesh);
          send_beats(0, 2, 0, half, length - half);
        end
        timeout = (recv_timeout != 0) ? recv_timeout :
            int'(u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.drain_bound);
        bound = int'(u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.drain_bound) + 256 + timeout;
        wait_delivered(cut_at + bound + 1000);
        $display("%s: message ended %0d cycles after the cut, bound %0d, %0d added beats", name,
                 closed_at - cut_at, bound, added_beats);
        if (added_beats != 1 || closed_at < cut_at) begin
          $display("FAIL %s: the open message was not ended by an added beat", name);
          failed = 1;
        end else if (closed_at - cut_at > longint'(bound) + CROSSING_MARGIN) begin
          $display("FAIL %s: the open message ended %0d cycles after the cut, bound %0d", name,
                   closed_at - cut_at, bound);
          failed = 1;
        end
        repeat (500) @(posedge clk_mesh);
        apb_read(0, ADDR_STREAM_STATUS + 12'(4 * 2), status);
        $display("%s: tile 0 STREAM_STATUS2 %h", name, status);
        if (!status[0]) begin
          $display("FAIL %s: tile 0 channel 2 not marked unreachable", name);
          failed = 1;
        end
      end
      "drop": begin
        int timeout;
        longint wait_until;
        logic [31:0] dropped;
        logic [31:0] status;
        loss_allowed = 1;
        min_length   = 100;
        setup_registers(256);
        for (int t = 0; t < NT; t++) begin
          for (int c = 0; c < CHANNELS; c++) plan_msgs[t][c] = 0;
        end
        plan_msgs[0][2] = 1;

        // Fill the stalled receiver until a segment waits for its credit
        stall[3] = 1;
        fork
          send_tile(0);
        join_none
        wait_until = mesh_cycle + 3000;
        do begin
          @(posedge clk_mesh);
        end while (!(u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.u_send.open &&
                     u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.u_send.beat_valid &&
                     !u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.u_send.beat_ready &&
                     u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.u_recv.slot_valid[2] == '1) &&
                   mesh_cycle < wait_until);
        repeat (50) @(posedge clk_mesh);
        apb_read(3, ADDR_STREAM_STATUS + 12'(4 * 2), status);
        $display("[%0d] receiver full, tile 3 STREAM_STATUS2 %h, resetting tile 0", mesh_cycle,
                 status);

        // The segment left open by the reset is closed without a credit
        @(posedge clk_tile[0]);
        rst_tile_n[0] <= 1'b0;
        repeat (10) @(posedge clk_tile[0]);
        rst_tile_n[0] <= 1'b1;
        repeat (300) @(posedge clk_mesh);
        apb_read(3, ADDR_STREAM_DROPPED + 12'(4 * 2), dropped);
        $display("[%0d] tile 3 STREAM_DROPPED2 %0d while stalled", mesh_cycle, dropped);
        if (dropped != 1) begin
          $display("FAIL %s: tile 3 STREAM_DROPPED2 %0d, expected 1", name, dropped);
          failed = 1;
        end

        // The dropped segment is skipped like a lost one and the message marked
        stall[3] = 0;
        wait_delivered(mesh_cycle + 5000);
        repeat (1000) @(posedge clk_mesh);
        apb_read(3, ADDR_TIMEOUT_COUNT, value);
        $display("%s: tile 3 CNT_TIMEOUT %0d, %0d TUSER marks, %0d added beats", name, value,
                 user_marks, added_beats);
        if (value != 1 || added_beats != 1) begin
          $display("FAIL %s: expected one skip and one added beat, seen %0d and %0d", name, value,
                   added_beats);
          failed = 1;
        end

        // The skip comes one receive timeout into the gap and ends the message
        timeout = int'(u_mesh.g_row[1].g_column[1].u_tile.u_ni.u_mesh.drain_bound);
        $display("%s: gap of %0d cycles, message ended %0d cycles after the skip", name,
                 gap_length, closed_at - skip_at);
        if (gap_length < timeout || gap_length > timeout + 2) begin
          $display("FAIL %s: the gap lasted %0d cycles, receive timeout %0d", name, gap_length,
                   timeout);
          failed = 1;
        end
        if (skip_at < 0 || closed_at < skip_at || closed_at - skip_at > CROSSING_MARGIN) begin
          $display("FAIL %s: message ended at %0d, skip at %0d", name, closed_at, skip_at);
          failed = 1;
        end
        check_channel_counters(3, 2, 1);

        // The channel carries its next message whole
        plan_msgs[0][2] = 2;
        send_tile(0);
        wait_delivered(mesh_cycle + 5000);
        apb_read(3, ADDR_STREAM_DROPPED + 12'(4 * 2), dropped);
        if (dropped != 1) begin
          $display("FAIL %s: tile 3 STREAM_DROPPED2 %0d at the end, expected 1", name, dropped);
          failed = 1;
        end
        apb_write(3, ADDR_CNT_CLEAR, 32'h0002_0000);
        apb_read(3, ADDR_STREAM_DROPPED + 12'(4 * 2), dropped);
        if (dropped != 0) begin
          $display("FAIL %s: STREAM_DROPPED2 %0d after CNT_CLEAR bit 17", name, dropped);
          failed = 1;
        end
        check_credits_home();
      end
      "unreachable": begin
        int drain;
        int probes_before;
        logic [31:0] status;
        logic [31:0] status_other;
        loss_allowed = 1;
        cut_without_detour(0);

        // Channel 0 of tile 0 has no route to tile 1 without a detour
        // Tile 1 sends nothing to tile 0, whose credit packets would need the
        // detour too.
        cut_channel[0][0] = 1;
        plan_msgs[1][2] = 0;
        watch_channel_wait = 1;
        send_all_tiles();
        wait_delivered(mesh_cycle + 40000);
        wait (sending_done[0]);
        watch_channel_wait = 0;
        if (!all_delivered()) begin
          $display("FAIL %s: the reachable channels did not finish while channel 0 was cut", name);
          failed = 1;
        end
        $display("%s: channel 0 of tile 0 waited %0d cycles at the front after its mark", name,
                 channel_waits);
        if (channel_waits != 0) begin
          $display("FAIL %s: a marked channel held s_axis for %0d cycles", name, channel_waits);
          failed = 1;
        end
        // NI_TIMEOUT + B_DECERR + 64 at PROBE_TTL 8 and BACKOFF_LIMIT 1
        check_hold(256 + 8 * (MESH_X + MESH_Y - 2) + 28 * 8 + 2 * 1 + 16 + 64);
        apb_read(0, ADDR_STREAM_STATUS, status);
        apb_read(0, ADDR_STREAM_STATUS + 12'(4 * 2), status_other);
        apb_read(0, ADDR_DECERR_COUNT, value);
        $display("%s: tile 0 STREAM_STATUS0 %h, STREAM_STATUS2 %h, CNT_DECERR %0d, %0d probes",
                 name, status, status_other, value, probes_sent);
        if (!status[0] || status_other[0]) begin
          $display("FAIL %s: only channel 0 should be marked unreachable", name);
          failed = 1;
        end
        if (value != 32'(plan_msgs[0][0])) begin
          $display("FAIL %s: tile 0 CNT_DECERR %0d, expected %0d", name, value, plan_msgs[0][0]);
          failed = 1;
        end

        // Probes follow one drain bound apart while the route stays out
        drain = int'(u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.drain_bound);
        probes_before = probes_sent;
        repeat (3 * drain + 100) @(posedge clk_mesh);
        $display("%s: %0d probes in %0d cycles, drain bound %0d", name,
                 probes_sent - probes_before, 3 * drain + 100, drain);
        if (probes_sent - probes_before < 1 || probes_sent - probes_before > 4) begin
          $display("FAIL %s: %0d probes from a marked channel in three drain bounds", name,
                   probes_sent - probes_before);
          failed = 1;
        end

        // A detour brings the route back, a probe clears the mark
        apb_write(0, ADDR_ROUTE_CFG, ROUTE_CFG_SHORT);
        repeat (3 * drain) @(posedge clk_mesh);
        apb_read(0, ADDR_STREAM_STATUS, status);
        $display("%s: tile 0 STREAM_STATUS0 %h after the detour was allowed", name, status);
        if (status[0]) begin
          $display("FAIL %s: channel 0 still marked after the route came back", name);
          failed = 1;
        end
        cut_channel[0][0] = 0;
        for (int c = 0; c < CHANNELS; c++) plan_msgs[0][c] += 4;
        send_tile(0);
        wait_delivered(mesh_cycle + 20000);
        apb_read(0, ADDR_DECERR_COUNT, value);
        if (value != 32'(plan_msgs[0][0] - 4)) begin
          $display("FAIL %s: tile 0 CNT_DECERR %0d after the route came back, expected %0d", name,
                   value, plan_msgs[0][0] - 4);
          failed = 1;
        end
        check_credits_home();
      end
      "lost_return": begin
        int drain;
        logic [31:0] status;
        loss_allowed = 1;

        // Tile 1 may not detour, so its packets toward tile 0 die at the cut
        // link, while segments from tile 0 to tile 1 take a detour
        cut_without_detour(1);
        cut_channel[0][0] = 1;
        cut_channel[1][2] = 1;
        send_all_tiles();
        wait_delivered(mesh_cycle + 60000);
        for (int t = 0; t < NT; t++) begin
          wait (sending_done[t]);
        end
        repeat (2000) @(posedge clk_mesh);
        if (!all_delivered()) begin
          $display("FAIL %s: the channels with a return route did not finish", name);
          failed = 1;
        end

        // The channel whose credits cannot return gives up within the bound,
        // 17 NI_TIMEOUT + 2 B_DRAIN + 64
        drain = int'(u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.drain_bound);
        check_hold(17 * 256 + 2 * drain + 64);
        for (int t = 0; t < NT - 1; t++) begin
          int expected;
          expected = 0;
          for (int c = 0; c < CHANNELS; c++) begin
            apb_read(t, ADDR_STREAM_STATUS + 12'(4 * c), status);
            if (status[0] != cut_channel[t][c]) begin
              $display("FAIL %s: tile %0d channel %0d UNREACHABLE %0d, expected %0d", name, t, c,
                       status[0], cut_channel[t][c]);
              failed = 1;
            end
            if (cut_channel[t][c]) begin
              $display("%s: tile %0d channel %0d delivered %0d of %0d messages whole", name, t, c,
                       got_msgs[dest_of(t, c)][t][c], plan_msgs[t][c]);
              expected += plan_msgs[t][c] - got_msgs[dest_of(t, c)][t][c];
            end
          end
          apb_read(t, ADDR_DECERR_COUNT, value);
          $display("%s: CNT_DECERR of tile %0d is %0d, expected %0d", name, t, value, expected);
          if (value != 32'(expected)) begin
            $display("FAIL %s: tile %0d CNT_DECERR %0d, expected %0d", name, t, value, expected);
            failed = 1;
          end
        end
      end
      "dest_move": begin
        int rounds;
        int dead_msgs;
        int singles;
        int expected;
        loss_allowed = 0;
        rounds = 6;
        dead_msgs = 0;
        for (int t = 0; t < NT; t++) begin
          apb_write(t, ADDR_ROUTE_CFG, 32'h0000_2608);
          apb_write(t, ADDR_NI_TIMEOUT, 32'd400);
          for (int c = 0; c < CHANNELS; c++) plan_msgs[t][c] = 0;
        end

        // Channel 0 of tile 0 moves between the dead tile 3 and tile 1
        // Each round sends single-beat messages to tile 3 back to back, then
        // at once a few messages to tile 1 on the same TID.
        for (int r = 0; r < rounds; r++) begin
          singles = $urandom_range(5, 2);
          dead_msgs += singles;
          $display("[%0d] round %0d: %0d messages to tile 3, then to tile 1", mesh_cycle, r,
                   singles);
          send_singles(0, 0, NT - 1, singles);
          plan_msgs[0][0] += $urandom_range(7, 3);
          send_tile(0);
          wait_delivered(mesh_cycle + 20000);
          if (!all_delivered()) begin
            $display("FAIL %s: round %0d: tile 1 got %0d of %0d messages", name, r,
                     expect_msg[1][0][0], plan_msgs[0][0]);
            failed = 1;
            break;
          end
        end

        // Every message to tile 3 counts one DECERR
        repeat (3000) @(posedge clk_mesh);
        apb_read(0, ADDR_DECERR_COUNT, value);
        expected = dead_msgs;
        $display("%s: CNT_DECERR of tile 0 is %0d, expected %0d", name, value, expected);
        if (value != 32'(expected)) begin
          $display("FAIL %s: tile 0 CNT_DECERR %0d, expected %0d", name, value, expected);
          failed = 1;
        end
        check_channel_counters(0, -1, 0);
        $display("%s: %0d notices came after their channel had moved on", name, stale_notices);
        if (stale_notices == 0) begin
          $display("FAIL %s: no notice outlived its generation, the case was not built", name);
          failed = 1;
        end
      end
      "reset_storm": begin
        string domain;
        int resets;
        int victim;
        int length;
        if (!$value$plusargs("domain=%s", domain)) domain = "tile";
        if (!$value$plusargs("resets=%d", resets)) resets = 40;
        loss_allowed  = 1;
        ready_percent = 50;
        valid_percent = 33;
        setup_registers(256);
        send_all_tiles();

        // Reset one domain again and again while every tile sends
        for (int n = 0; n < resets; n++) begin
          repeat ($urandom_range(300, 30)) @(posedge clk_mesh);
          if (domain == "mesh") begin
            length = $urandom_range(10, 1);
            $display("[%0d] reset %0d: mesh for %0d cycles", mesh_cycle, n, length);
            rst_mesh_n <= 1'b0;
            repeat (length) @(posedge clk_mesh);
            rst_mesh_n <= 1'b1;
            repeat (40) @(posedge clk_mesh);
            setup_registers(256);
          end else begin
            victim = $urandom_range(NT - 1);
            length = $urandom_range(12, 1);
            $display("[%0d] reset %0d: tile %0d for %0d tile cycles", mesh_cycle, n, victim,
                     length);
            @(posedge clk_tile[victim]);
            rst_tile_n[victim] <= 1'b0;
            repeat (length) @(posedge clk_tile[victim]);
            rst_tile_n[victim] <= 1'b1;
          end
        end

        // Every channel carries new messages whole after the last reset
        for (int t = 0; t < NT; t++) begin
          wait (sending_done[t]);
        end
        $display("[%0d] resets over, %0d added beats so far, sending a last round", mesh_cycle,
                 added_beats);
        for (int t = 0; t < NT; t++) begin
          automatic int tt = t;
          sending_done[t] = 0;
          for (int c = 0; c < CHANNELS; c++) plan_msgs[t][c] += 4;
          fork
            send_tile(tt);
          join_none
        end
        wait_delivered(mesh_cycle + 40000);
        check_credits_home();
      end
      default: begin
        $display("FAIL %s: no such test", name);
        $finish;
      end
    endcase

    for (int t = 0; t < NT; t++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (channel_short(t, c)) begin
          $display("FAIL %s: tile %0d channel %0d delivered %0d of %0d messages", name, dest_of(
                   t, c), c, expect_msg[dest_of(t, c)][t][c], plan_msgs[t][c]);
          failed = 1;
        end
      end
    end
    $display("%s: %0d beats checked in %0d mesh cycles, %0d TUSER marks, %0d added beats", name,
             beats_checked, mesh_cycle, user_marks, added_beats);
    if (failed) begin
      $display("FAIL %s", name);
    end else begin
      $display("PASS %s", name);
    end
    $finish;
  end

  // Time the longest hold of s_axis at tile 0, in mesh cycles
  always @(posedge clk_mesh) begin
    if (s_axis_tvalid[0] && !s_axis_tready[0] && rst_tile_n[0]) begin
      if (hold_start < 0) hold_start = mesh_cycle;
      if (mesh_cycle - hold_start > hold_longest) begin
        hold_longest = mesh_cycle - hold_start;
        hold_longest_at = hold_start;
      end
    end else begin
      hold_start = -1;
    end
  end

  // Count the cycles in which a beat of tile 0 channel 0 waits for its own
  // channel once the channel has been marked unreachable
  always @(posedge clk_mesh) begin
    if (watch_channel_wait) begin
      if (u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.u_send.unreachable[0]) begin
        channel_marked = 1;
      end
      if (channel_marked && u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.u_send.beat_valid &&
          !u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.u_send.beat_ready &&
          u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.u_send.beat.id == 4'd0 &&
          (!u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.u_send.open ||
           u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.u_send.open_ch == 2'd0)) begin
        channel_waits++;
      end
    end
  end

  // Count notices that reach tile 0 after their channel has moved on
  always @(posedge clk_mesh) begin
    lnc_pkg::head_t head;
    head = u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.back_head;
    if (u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.notice_in_valid &&
        lnc_axis_ni_pkg::head_generation(head) !=
        u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.u_send.gen[head.ret.tag[1:0]]) begin
      stale_notices++;
      $display("[%0d] tile 0: notice of generation %0d for channel %0d, which is at %0d",
               mesh_cycle, lnc_axis_ni_pkg::head_generation(head), head.ret.tag[3:0],
               u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.u_send.gen[head.ret.tag[1:0]]);
    end
  end

  // Count probe syncs of tile 0, syncs of a channel marked unreachable
  always @(posedge clk_mesh) begin
    if (u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.u_send.sync_valid &&
        u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.u_send.sync_ready &&
        u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.u_send.unreachable[
            u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.u_send.sync_ch]) begin
      probes_sent++;
      $display("[%0d] tile 0: probe sync for channel %0d", mesh_cycle,
               u_mesh.g_row[0].g_column[0].u_tile.u_ni.u_mesh.u_send.sync_ch);
    end
  end

endmodule
