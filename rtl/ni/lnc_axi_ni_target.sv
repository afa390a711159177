// AXI NI target side

module lnc_axi_ni_target #(
    parameter int FLIT_W = 256,
    parameter int ADDR_W = 40,
    parameter int WBUF_BEATS = 512,
    parameter int RBUF_BEATS = 512,
    localparam int SLOT_W = lnc_ni_pkg::TARGET_ID_W,
    localparam int NUM_SLOTS = lnc_ni_pkg::NUM_SLOTS,
    localparam int DATA_W = lnc_ni_pkg::DATA_W,
    localparam int STRB_W = lnc_ni_pkg::STRB_W
) (
    input logic clk,
    input logic rst_n,
    input logic mesh_up,

    // AXI4 master
    lnc_axi_if.master m_axi,

    // Request flits
    input  logic                             req_flit_valid,
    output logic                             req_flit_ready,
    input  lnc_pkg::flit_kind_e              req_flit_kind,
    input  logic                             req_flit_poison,
    input  logic                [FLIT_W-1:0] req_flit_data,

    // Response flits
    output logic                             resp_flit_valid,
    input  logic                             resp_flit_ready,
    output lnc_pkg::flit_kind_e              resp_flit_kind,
    output logic                [FLIT_W-1:0] resp_flit_data,

    // Slots in use on this side
    output logic [NUM_SLOTS-1:0] busy
);

  import lnc_pkg::*;
  import lnc_ni_pkg::*;

  localparam int RBUF_AW = $clog2(RBUF_BEATS);
  localparam int REGION_W = 6;
  localparam int W_DEPTH = 3;
  localparam int BEATS_W = BEAT_COUNT_W;

  typedef struct packed {
    logic              write;
    logic [SLOT_W-1:0] slot;
    logic [SLOT_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    attr_t             attr;
  } command_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              write;
    resp_e             resp;
  } refusal_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    resp_e             resp;
  } b_entry_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } w_beat_t;

  logic mesh_up_q;
  logic mesh_down;

  command_t cmd_in;
  command_t cmd;
  coord_t cmd_src;
  logic exclusive_paired;
  logic [SLOT_W-1:0] exclusive_id;
  logic [SLOT_W-1:0] b_slot;
  logic [NUM_SLOTS-1:0] slot_busy;
  logic [NUM_SLOTS-1:0] held;
  logic cmd_push;
  logic cmd_push_ready;
  logic cmd_valid;
  logic cmd_pop;
  refusal_t refusal_in;
  refusal_t refusal;
  logic refusal_push;
  logic refusal_push_ready;
  logic refusal_valid;
  logic refusal_pop;

  logic [BEATS_W-1:0] wbuf_reserve_beats;
  logic wbuf_reserve_ok;
  logic wbuf_wr_en;
  logic [DATA_W+STRB_W-1:0] wbuf_wr_data;
  logic wbuf_commit;
  logic wbuf_rollback;
  logic wbuf_rd_en;
  logic [DATA_W+STRB_W-1:0] wbuf_rd_data;

  logic [BEATS_W-1:0] cmd_beats;
  logic cmd_clear;
  logic aw_free;
  logic ar_free;
  logic aw_load;
  logic ar_load;
  logic w_job_ready;
  logic w_job_valid;
  logic [7:0] w_job_len;
  logic w_job_pop;
  logic [7:0] w_beat;
  logic w_issue;
  logic w_stage_valid;
  logic w_stage_last;
  logic [$clog2(W_DEPTH+1)-1:0] w_count;
  w_beat_t w_out;

  logic rbuf_reserve_ok;
  logic [RBUF_AW-1:0] rbuf_reserve_base;
  logic [REGION_W-1:0] rbuf_reserve_region;
  logic rbuf_rd_en;
  logic [RBUF_AW-1:0] rbuf_rd_addr;
  logic [DATA_W+1:0] rbuf_rd_data;
  logic rbuf_free_valid;
  logic [REGION_W-1:0] rbuf_free_region;
  logic r_take;
  logic r_write_valid;
  logic [RBUF_AW-1:0] r_write_addr;
  logic [DATA_W+1:0] r_write_data;

  logic [NUM_SLOTS-1:0] orphan;
  logic orphan_open;
  logic [RBUF_AW-1:0] slot_base[NUM_SLOTS];
  logic [REGION_W-1:0] slot_region[NUM_SLOTS];
  logic [BEATS_W-1:0] slot_beats[NUM_SLOTS];

  b_entry_t b_entry;
  b_entry_t b_head;
  logic b_push;
  logic b_push_ready;
  logic b_valid;
  logic b_pop;
  logic rdone_valid;
  logic rdone_pop;
  logic [SLOT_W-1:0] rdone_slot;
  logic [SLOT_W-1:0] info_slot;
  logic done_valid;
  logic [SLOT_W-1:0] done_slot;

  // Watch the mesh side
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mesh_up_q <= 1'b0;
    end else begin
      mesh_up_q <= mesh_up;
    end
  end

  assign mesh_down = mesh_up_q && !mesh_up;

  // Unpack requests
  lnc_axi_ni_req_unpack #(
      .FLIT_W(FLIT_W),
      .ADDR_W(ADDR_W)
  ) u_req_unpack (
      .clk               (clk),
      .rst_n             (rst_n),
      .mesh_up           (mesh_up),
      .in_valid          (req_flit_valid),
      .in_ready          (req_flit_ready),
      .in_kind           (req_flit_kind),
      .in_poison         (req_flit_poison),
      .in_data           (req_flit_data),
      .wbuf_reserve_beats(wbuf_reserve_beats),
      .wbuf_reserve_ok   (wbuf_reserve_ok),
      .wbuf_wr_en        (wbuf_wr_en),
      .wbuf_wr_data      (wbuf_wr_data),
      .wbuf_commit       (wbuf_commit),
      .wbuf_rollback     (wbuf_rollback),
      .cmd_valid         (cmd_push),
      .cmd_ready         (cmd_push_ready),
      .cmd_write         (cmd_in.write),
      .cmd_slot          (cmd_in.slot),
      .cmd_addr          (cmd_in.addr),
      .cmd_attr          (cmd_in.attr),
      .cmd_src           (cmd_src),
      .exclusive_paired  (exclusive_paired),
      .refuse_valid      (refusal_push),
      .refuse_ready      (refusal_push_ready),
      .refuse_slot       (refusal_in.slot),
      .refuse_write      (refusal_in.write),
      .refuse_resp       (refusal_in.resp)
  );

  // Give an exclusive write the ID of its exclusive read
  // The slave's monitor pairs the two by ID, so the ID of an exclusive read is
  // kept from reuse until the same initiator thread, its source tile and AXI
  // ID, sends the exclusive write.
  lnc_axi_ni_exclusive u_exclusive (
      .clk           (clk),
      .rst_n         (rst_n),
      .mesh_up       (mesh_up),
      .src           (cmd_src),
      .id            (cmd_in.attr.id),
      .paired        (exclusive_paired),
      .paired_id     (exclusive_id),
      .reserve       (cmd_push && !cmd_in.write && cmd_in.attr.lock),
      .reserve_slot  (cmd_in.slot),
      .claim         (cmd_push && cmd_in.write && cmd_in.attr.lock),
      .claim_slot    (cmd_in.slot),
      .response_valid(m_axi.bvalid && m_axi.bready),
      .response_id   (m_axi.bid),
      .response_slot (b_slot),
      .held          (held)
  );

  assign cmd_in.id = (cmd_in.write && cmd_in.attr.lock) ? exclusive_id : cmd_in.slot;

  lnc_axi_ni_wbuf #(
      .DEPTH(WBUF_BEATS)
  ) u_wbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .reserve_beats(wbuf_reserve_beats),
      .reserve_ok   (wbuf_reserve_ok),
      .wr_en        (wbuf_wr_en),
      .wr_data      (wbuf_wr_data),
      .commit       (wbuf_commit),
      .rollback     (wbuf_rollback),
      .issue        (aw_load),
      .issue_beats  (cmd_beats),
      .drop_unissued(!mesh_up),
      .rd_en        (wbuf_rd_en),
      .rd_data      (wbuf_rd_data)
  );

  // Queue requests in arrival order
  lnc_axi_ni_fifo #(
      .WIDTH($bits(command_t)),
      .DEPTH(4)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (!mesh_up),
      .in_valid (cmd_push),
      .in_ready (cmd_push_ready),
      .in_data  (cmd_in),
      .out_valid(cmd_valid),
      .out_ready(cmd_pop),
      .out_data (cmd),
      .count    ()
  );

  lnc_axi_ni_fifo #(
      .WIDTH($bits(refusal_t)),
      .DEPTH(2)
  ) u_refusal_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (!mesh_up),
      .in_valid (refusal_push),
      .in_ready (refusal_push_ready),
      .in_data  (refusal_in),
      .out_valid(refusal_valid),
      .out_ready(refusal_pop),
      .out_data (refusal),
      .count    ()
  );

  // Issue the oldest request
  // A request with a higher timeout count than its source's last waits until
  // every earlier request has finished on m_axi. Every request waits while a
  // request issued before a mesh reset is still open on m_axi, because the
  // count table restarts with the mesh side and no longer orders the two.
  assign cmd_beats = BEATS_W'(cmd.attr.len) + BEATS_W'(1);
  assign aw_free   = !m_axi.awvalid || m_axi.awready;
  assign ar_free   = !m_axi.arvalid || m_axi.arready;
  assign cmd_clear = !orphan_open && (!cmd.attr.advance || (slot_busy == '0));
  assign aw_load   = mesh_up && cmd_valid && cmd_clear && cmd.write && aw_free && w_job_ready;
  assign ar_load   = mesh_up && cmd_valid && cmd_clear && !cmd.write && ar_free && rbuf_reserve_ok;
  assign cmd_pop   = aw_load || ar_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi.awvalid <= 1'b0;
      m_axi.arvalid <= 1'b0;
    end else begin
      if (aw_load) begin
        m_axi.awvalid <= 1'b1;
      end else if (m_axi.awready) begin
        m_axi.awvalid <= 1'b0;
      end
      if (ar_load) begin
        m_axi.arvalid <= 1'b1;
      end else if (m_axi.arready) begin
        m_axi.arvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      m_axi.awid <= cmd.id;
      m_axi.awaddr <= cmd.addr;
      m_axi.awlen <= cmd.attr.len;
      m_axi.awsize <= cmd.attr.size;
      m_axi.awburst <= cmd.attr.burst;
      m_axi.awlock <= cmd.attr.lock;
      m_axi.awcache <= cmd.attr.cache;
      m_axi.awprot <= cmd.attr.prot;
      m_axi.awqos <= cmd.attr.qos;
    end
    if (ar_load) begin
      m_axi.arid <= cmd.id;
      m_axi.araddr <= cmd.addr;
      m_axi.arlen <= cmd.attr.len;
      m_axi.arsize <= cmd.attr.size;
      m_axi.arburst <= cmd.attr.burst;
      m_axi.arlock <= cmd.attr.lock;
      m_axi.arcache <= cmd.attr.cache;
      m_axi.arprot <= cmd.attr.prot;
      m_axi.arqos <= cmd.attr.qos;
    end
  end

  // Send write data of issued writes
  lnc_axi_ni_fifo #(
      .WIDTH(8),
      .DEPTH(4)
  ) u_w_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (aw_load),
      .in_ready (w_job_ready),
      .in_data  (cmd.attr.len),
      .out_valid(w_job_valid),
      .out_ready(w_job_pop),
      .out_data (w_job_len),
      .count    ()
  );

  assign w_issue = w_job_valid && (w_count + 2'(w_stage_valid) < 2'(W_DEPTH));
  assign w_job_pop = w_issue && (w_beat == w_job_len);
  assign wbuf_rd_en = w_issue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_beat <= '0;
      w_stage_valid <= 1'b0;
      w_stage_last <= 1'b0;
    end else begin
      w_stage_valid <= w_issue;
      w_stage_last  <= w_job_pop;
      if (w_job_pop) begin
        w_beat <= '0;
      end else if (w_issue) begin
        w_beat <= w_beat + 8'd1;
      end
    end
  end

  lnc_axi_ni_fifo #(
      .WIDTH($bits(w_beat_t)),
      .RESERVED(1'b1),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (w_stage_valid),
      .in_ready (),
      .in_data  ({wbuf_rd_data[DATA_W-1:0], wbuf_rd_data[DATA_W+:STRB_W], w_stage_last}),
      .out_valid(m_axi.wvalid),
      .out_ready(m_axi.wready),
      .out_data (w_out),
      .count    (w_count)
  );

  assign m_axi.wdata = w_out.data;
  assign m_axi.wstrb = w_out.strb;
  assign m_axi.wlast = w_out.last;

  // Collect read data
  lnc_axi_ni_rob #(
      .WIDTH  (DATA_W + 2),
      .DEPTH  (RBUF_BEATS),
      .REGIONS(1 << REGION_W)
  ) u_rbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .reserve_beats (cmd_beats),
      .reserve_ok    (rbuf_reserve_ok),
      .reserve_fire  (ar_load),
      .reserve_base  (rbuf_reserve_base),
      .reserve_region(rbuf_reserve_region),
      .free_valid    (rbuf_free_valid),
      .free_region   (rbuf_free_region),
      .wr_en         (r_write_valid),
      .wr_addr       (r_write_addr),
      .wr_data       (r_write_data),
      .rd_en         (rbuf_rd_en),
      .rd_addr       (rbuf_rd_addr),
      .rd_data       (rbuf_rd_data)
  );

  assign m_axi.rready = mesh_up;
  assign r_take = m_axi.rvalid && m_axi.rready;

  // Register read beats before the buffer
  // The write address fans out to every macro of the buffer, so it leaves a
  // register. The completion below is still queued when the last beat is
  // taken, a cycle before that beat is written. This is safe because the
  // packer starts reading a burst no earlier than two cycles after the queue
  // takes its completion.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_write_valid <= 1'b0;
    end else begin
      r_write_valid <= r_take;
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      r_write_addr <= slot_base[m_axi.rid] + RBUF_AW'(slot_beats[m_axi.rid]);
      r_write_data <= {m_axi.rresp, m_axi.rdata};
    end
  end

  lnc_axi_ni_fifo #(
      .WIDTH(SLOT_W),
      .RESERVED(1'b1),
      .DEPTH(NUM_SLOTS)
  ) u_rdone_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (r_take && m_axi.rlast),
      .in_ready (),
      .in_data  (m_axi.rid),
      .out_valid(rdone_valid),
      .out_ready(rdone_pop),
      .out_data (rdone_slot),
      .count    ()
  );

  // Take write responses, dropping those of orphaned requests
  assign m_axi.bready = mesh_up && (orphan[b_slot] || b_push_ready);
  assign b_push = m_axi.bvalid && m_axi.bready && !orphan[b_slot];
  assign b_entry = '{slot: b_slot, resp: resp_e'(m_axi.bresp)};

  lnc_axi_ni_fifo #(
      .WIDTH($bits(b_entry_t)),
      .DEPTH(2)
  ) u_b_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (!mesh_up),
      .in_valid (b_push),
      .in_ready (b_push_ready),
      .in_data  (b_entry),
      .out_valid(b_valid),
      .out_ready(b_pop),
      .out_data (b_head),
      .count    ()
  );

  // Register the busy slots for the mesh side's synchronizer
  // Bit r of held moves from a reservation to a loan in one edge and can
  // glitch low on the way, so only a flop may feed the crossing.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      busy <= slot_busy | held;
    end
  end

  // Track slots
  assign orphan_open = ((slot_busy & orphan) != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy <= '0;
      orphan <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if ((aw_load || ar_load) && (cmd.slot == SLOT_W'(s))) begin
          slot_busy[s] <= 1'b1;
          orphan[s] <= 1'b0;
        end else begin
          if ((m_axi.bvalid && m_axi.bready && (b_slot == SLOT_W'(s))) ||
              (done_valid && (done_slot == SLOT_W'(s)))) begin
            slot_busy[s] <= 1'b0;
          end
          if (mesh_down && slot_busy[s]) begin
            orphan[s] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (ar_load && (cmd.slot == SLOT_W'(s))) begin
        slot_base[s]   <= rbuf_reserve_base;
        slot_region[s] <= rbuf_reserve_region;
        slot_beats[s]  <= '0;
      end else if (r_take && (m_axi.rid == SLOT_W'(s))) begin
        slot_beats[s] <= slot_beats[s] + BEATS_W'(1);
      end
    end
  end

  // Packetize responses
  lnc_axi_ni_resp_pack #(
      .FLIT_W  (FLIT_W),
      .RBUF_AW (RBUF_AW),
      .REGION_W(REGION_W)
  ) u_resp_pack (
      .clk             (clk),
      .rst_n           (rst_n),
      .mesh_up         (mesh_up),
      .b_valid         (b_valid),
      .b_ready         (b_pop),
      .b_slot          (b_head.slot),
      .b_resp          (b_head.resp),
      .refuse_valid    (refusal_valid),
      .refuse_ready    (refusal_pop),
      .refuse_slot     (refusal.slot),
      .refuse_write    (refusal.write),
      .refuse_resp     (refusal.resp),
      .rdone_valid     (rdone_valid),
      .rdone_ready     (rdone_pop),
      .rdone_slot      (rdone_slot),
      .info_slot       (info_slot),
      .info_base       (slot_base[info_slot]),
      .info_region     (slot_region[info_slot]),
      .info_beats      (slot_beats[info_slot]),
      .info_orphan     (orphan[info_slot]),
      .done_valid      (done_valid),
      .done_slot       (done_slot),
      .rbuf_rd_en      (rbuf_rd_en),
      .rbuf_rd_addr    (rbuf_rd_addr),
      .rbuf_rd_data    (rbuf_rd_data),
      .rbuf_free_valid (rbuf_free_valid),
      .rbuf_free_region(rbuf_free_region),
      .out_valid       (resp_flit_valid),
      .out_ready       (resp_flit_ready),
      .out_kind        (resp_flit_kind),
      .out_data        (resp_flit_data)
  );

endmodule
