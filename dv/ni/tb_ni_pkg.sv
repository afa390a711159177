// NI testbench models

package tb_ni_pkg;
  import lnc_pkg::*;
  import lnc_ni_pkg::*;

`ifndef TB_NI_FLIT_W
  `define TB_NI_FLIT_W 256
`endif

  // Testbench configuration
  parameter int FLIT_W = `TB_NI_FLIT_W;
  parameter int MESH_X = 2;
  parameter int MESH_Y = 2;
  parameter int NT = MESH_X * MESH_Y;
  parameter int ADDR_W = 44;
  parameter int TILE_LSB = 32;
  parameter int NUM_VC = 2;
  parameter int NUM_RVC = 3;
  parameter int VC_DEPTH = 8;
  parameter int RVC_DEPTH = 4;
  parameter int NVC = NUM_CLASSES * (NUM_VC + NUM_RVC);
  parameter int CHUNKS = FLIT_W / 64;
  parameter int LINES = 16;
  parameter int ERROR_LINE = 15;
  parameter int LINE_LSB = 11;
  parameter int MASTER_LSB = 24;

  typedef virtual lnc_axi_if #(
      .ID_W  (8),
      .ADDR_W(ADDR_W)
  ) ini_vif_t;
  typedef virtual lnc_axi_if #(
      .ID_W  (6),
      .ADDR_W(ADDR_W)
  ) tgt_vif_t;
  typedef virtual lnc_flit_if #(.FLIT_W(FLIT_W)) flit_vif_t;
  typedef virtual lnc_credit_if credit_vif_t;
  typedef virtual tb_ni_apb_if apb_vif_t;

  typedef bit [ADDR_W-1:0] addr_t;

  // Response sets
  localparam bit [3:0] ALLOW_OKAY = 4'b0001;
  localparam bit [3:0] ALLOW_EXOKAY = 4'b0010;
  localparam bit [3:0] ALLOW_SLVERR = 4'b0100;
  localparam bit [3:0] ALLOW_DECERR = 4'b1000;

  // Memory contents before any write
  function automatic bit [7:0] initial_byte(addr_t addr);
    return 8'(addr ^ (addr >> 8) ^ (addr >> 16) ^ (addr >> 32) ^ 8'h5A);
  endfunction

  // Address of a line that one master owns in one tile
  function automatic addr_t line_addr(int dst_x, int dst_y, int master, int line);
    addr_t addr;
    addr = '0;
    addr[TILE_LSB+:8] = {4'(dst_y), 4'(dst_x)};
    addr[MASTER_LSB+:8] = 8'(master);
    addr[LINE_LSB+:8] = 8'(line);
    return addr;
  endfunction

  // One AXI transaction as the master sees it
  class ni_txn;
    int serial;
    bit write;
    int master;
    int dst;
    int line;
    bit outside;
    bit [7:0] id;
    addr_t addr;
    bit [7:0] len;
    bit lock;
    bit [63:0] data[$];
    bit [7:0] strb[$];
    bit [3:0] allowed;
    bit [1:0] beat_resp[$];
    bit uncertain;
    bit done;
    int beats_seen;
    bit [1:0] resp_seen;
    int tag = -1;
    int generation = -1;
  endclass

  // Expected memory and transaction bookkeeping
  class scoreboard;
    bit [7:0] memory[addr_t];
    bit unknown[addr_t];
    bit line_busy[int];
    ni_txn open[$];
    bit target_resetting[NT];
    bit mesh_resetting;
    int serial;
    int errors;
    int completed;
    int error_responses;
    int checked_beats;

    function new();
      serial = 0;
      errors = 0;
      completed = 0;
      error_responses = 0;
      checked_beats = 0;
    endfunction

    function void fail(string message);
      errors++;
      $error("%s", message);
    endfunction

    function bit [7:0] expected_byte(addr_t addr);
      if (memory.exists(addr)) begin
        return memory[addr];
      end
      return initial_byte(addr);
    endfunction

    function bit byte_unknown(addr_t addr);
      return unknown.exists(addr);
    endfunction

    function int line_key(int master, int dst, int line);
      return (master << 16) | (dst << 8) | line;
    endfunction

    // Claim a free line of a master in a tile
    function int claim_line(int master, int dst, bit allow_error_line);
      int line;
      for (int attempt = 0; attempt < 32; attempt++) begin
        line = $urandom_range(allow_error_line ? LINES - 1 : LINES - 2, 0);
        if (!line_busy.exists(line_key(master, dst, line))) begin
          line_busy[line_key(master, dst, line)] = 1'b1;
          return line;
        end
      end
      return -1;
    endfunction

    function void release_line(ni_txn txn);
      if (!txn.outside && line_busy.exists(line_key(txn.master, txn.dst, txn.line))) begin
        line_busy.delete(line_key(txn.master, txn.dst, txn.line));
      end
    endfunction

    function void add(ni_txn txn);
      txn.serial = serial++;
      if (!txn.outside && (target_resetting[txn.dst] || mesh_resetting)) begin
        txn.allowed |= ALLOW_SLVERR;
        txn.uncertain = 1'b1;
      end
      open.push_back(txn);
    endfunction

    // Find an open request by its address
    function ni_txn find(int master, addr_t addr, bit write);
      foreach (open[i]) begin
        if (!open[i].done && open[i].master == master && open[i].addr == addr &&
            open[i].write == write) begin
          return open[i];
        end
      end
      return null;
    endfunction

    // Mark the bytes of a write whose outcome is not known
    function void forget_write(ni_txn txn);
      if (txn.outside) begin
        return;
      end
      for (int beat = 0; beat <= txn.len; beat++) begin
        for (int b = 0; b < 8; b++) begin
          if (txn.strb[beat][b]) begin
            unknown[txn.addr+addr_t'(beat*8+b)] = 1'b1;
          end
        end
      end
    endfunction

    // Apply a write that completed
    function void commit_write(ni_txn txn);
      for (int beat = 0; beat <= txn.len; beat++) begin
        for (int b = 0; b < 8; b++) begin
          if (txn.strb[beat][b]) begin
            memory[txn.addr+addr_t'(beat*8+b)] = txn.data[beat][b*8+:8];
            if (unknown.exists(txn.addr + addr_t'(beat * 8 + b))) begin
              unknown.delete(txn.addr + addr_t'(beat * 8 + b));
            end
          end
        end
      end
    endfunction

    function void close(ni_txn txn);
      txn.done = 1'b1;
      completed++;
      release_line(txn);
      foreach (open[i]) begin
        if (open[i] == txn) begin
          open.delete(i);
          break;
        end
      end
    endfunction

    // Check a write response
    function void check_b(ni_txn txn, bit [1:0] resp);
      if (!txn.allowed[resp]) begin
        fail($sformatf(
             "master %0d write %0d id %0h addr %h: BRESP %0d, allowed %b",
             txn.master,
             txn.serial,
             txn.id,
             txn.addr,
             resp,
             txn.allowed
             ));
      end
      if (resp != RESP_OKAY && resp != RESP_EXOKAY) begin
        error_responses++;
      end
      txn.resp_seen = resp;
      // Apply a plain write, or an exclusive write that succeeded
      if (resp == RESP_EXOKAY || (resp == RESP_OKAY && !txn.lock)) begin
        commit_write(txn);
      end else if (resp == RESP_SLVERR && txn.line != ERROR_LINE) begin
        forget_write(txn);
      end
      close(txn);
    endfunction

    // Check one read beat
    function void check_r(ni_txn txn, int beat, bit [63:0] data, bit [1:0] resp);
      addr_t addr;
      if (!txn.allowed[resp]) begin
        fail($sformatf(
             "master %0d read %0d id %0h addr %h beat %0d: RRESP %0d, allowed %b",
             txn.master,
             txn.serial,
             txn.id,
             txn.addr,
             beat,
             resp,
             txn.allowed
             ));
      end
      // Check a response set per beat exactly
      if (txn.beat_resp.size() > beat) begin
        if (resp != txn.beat_resp[beat]) begin
          fail($sformatf(
               "master %0d read %0d id %0h addr %h beat %0d: RRESP %0d, expected %0d",
               txn.master,
               txn.serial,
               txn.id,
               txn.addr,
               beat,
               resp,
               txn.beat_resp[beat]
               ));
        end
      end else if (beat > 0 && resp != txn.resp_seen && txn.line != ERROR_LINE) begin
        fail($sformatf("master %0d read %0d: RRESP changed within the burst", txn.master, txn.serial
             ));
      end
      txn.resp_seen = resp;
      if (resp == RESP_OKAY || resp == RESP_EXOKAY) begin
        for (int b = 0; b < 8; b++) begin
          addr = txn.addr + addr_t'(beat * 8 + b);
          if (!byte_unknown(addr) && data[b*8+:8] != expected_byte(addr)) begin
            fail($sformatf(
                 "master %0d read %0d addr %h beat %0d byte %0d: %h, expected %h",
                 txn.master,
                 txn.serial,
                 txn.addr,
                 beat,
                 b,
                 data[b*8+:8],
                 expected_byte(
                     addr
                 )
                 ));
          end
        end
        checked_beats++;
      end
      if (beat == txn.len) begin
        if (resp != RESP_OKAY && resp != RESP_EXOKAY) begin
          error_responses++;
        end
        close(txn);
      end
    endfunction

    // Drop the open transactions of a master whose tile was reset
    function void drop_master(int master);
      for (int i = open.size() - 1; i >= 0; i--) begin
        if (open[i].master == master) begin
          if (open[i].write) begin
            forget_write(open[i]);
          end
          release_line(open[i]);
          open[i].done = 1'b1;
          open.delete(i);
        end
      end
    endfunction

    // Allow SLVERR for the open transactions of one master
    // A timeout at the master's NI lets targets refuse its older requests.
    function void allow_slverr_master(int master);
      foreach (open[i]) begin
        if (!open[i].outside && open[i].master == master) begin
          open[i].allowed |= ALLOW_SLVERR;
          open[i].uncertain = 1'b1;
        end
      end
    endfunction

    // Allow SLVERR for every open transaction, or those to one tile
    function void allow_slverr(int dst);
      foreach (open[i]) begin
        if (!open[i].outside && (dst < 0 || open[i].dst == dst)) begin
          open[i].allowed |= ALLOW_SLVERR;
          open[i].uncertain = 1'b1;
        end
      end
    endfunction
  endclass

  // AXI master of one tile
  class axi_master;
    ini_vif_t vif;
    scoreboard board;
    int tile;
    ni_txn aw_queue[$];
    ni_txn w_queue[$];
    ni_txn ar_queue[$];
    ni_txn write_open[int][$];
    ni_txn read_open[int][$];
    int w_beat;
    bit r_in_burst;
    bit [7:0] r_burst_id;
    int r_beat;
    int valid_pct;
    int ready_pct;
    longint cycle;
    int issued;
    bit armed;
    bit in_reset;
    bit aw_hold;
    bit w_hold;
    bit ar_hold;

    function new(ini_vif_t vif, scoreboard board, int tile);
      this.vif = vif;
      this.board = board;
      this.tile = tile;
      valid_pct = 90;
      ready_pct = 90;
      cycle = 0;
      issued = 0;
      armed = 1'b0;
      in_reset = 1'b1;
      aw_hold = 1'b0;
      w_hold = 1'b0;
      ar_hold = 1'b0;
      clear();
    endfunction

    function void clear();
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
      write_open.delete();
      read_open.delete();
      w_beat = 0;
      r_in_burst = 1'b0;
    endfunction

    function int outstanding();
      int count;
      count = aw_queue.size() + ar_queue.size() + w_queue.size();
      foreach (write_open[id]) count += write_open[id].size();
      foreach (read_open[id]) count += read_open[id].size();
      return count;
    endfunction

    // Queue a transaction for issue
    function void issue(ni_txn txn);
      issued++;
      board.add(txn);
      if (txn.write) begin
        aw_queue.push_back(txn);
        w_queue.push_back(txn);
        write_open[txn.id].push_back(txn);
      end else begin
        ar_queue.push_back(txn);
        read_open[txn.id].push_back(txn);
      end
    endfunction

    // Take the handshakes that the next clock edge completes
    // Sampling in the middle of the cycle keeps the models free of races with
    // the design, whose outputs change only at the edge.
    function void sample (bit tile_in_reset);
      in_reset = tile_in_reset;
      if (in_reset) begin
        if (outstanding() != 0 && !armed) begin
          board.drop_master(tile);
          clear();
        end
        return;
      end
      aw_hold = vif.awvalid && !vif.awready;
      w_hold  = vif.wvalid && !vif.wready;
      ar_hold = vif.arvalid && !vif.arready;
      if (vif.awvalid && vif.awready) begin
        void'(aw_queue.pop_front());
      end
      if (vif.wvalid && vif.wready) begin
        if (vif.wlast) begin
          void'(w_queue.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (vif.arvalid && vif.arready) begin
        void'(ar_queue.pop_front());
      end
      if (vif.bvalid && vif.bready) begin
        take_b(vif.bid, vif.bresp);
      end
      if (vif.rvalid && vif.rready) begin
        take_r(vif.rid, vif.rdata, vif.rresp, vif.rlast);
      end
    endfunction

    // Drive the next cycle
    function void drive();
      cycle++;
      if (in_reset) begin
        if (!armed) begin
          drive_idle();
        end
        return;
      end
      if (!aw_hold) begin
        if (aw_queue.size() != 0 && $urandom_range(99) < valid_pct) begin
          drive_aw(aw_queue[0]);
        end else begin
          vif.awvalid <= 1'b0;
        end
      end
      if (!w_hold) begin
        if (w_queue.size() != 0 && $urandom_range(99) < valid_pct) begin
          vif.wvalid <= 1'b1;
          vif.wdata  <= w_queue[0].data[w_beat];
          vif.wstrb  <= w_queue[0].strb[w_beat];
          vif.wlast  <= (w_beat == w_queue[0].len);
        end else begin
          vif.wvalid <= 1'b0;
        end
      end
      if (!ar_hold) begin
        if (ar_queue.size() != 0 && $urandom_range(99) < valid_pct) begin
          drive_ar(ar_queue[0]);
        end else begin
          vif.arvalid <= 1'b0;
        end
      end
      vif.bready <= ($urandom_range(99) < ready_pct);
      vif.rready <= ($urandom_range(99) < ready_pct);
    endfunction

    function void drive_idle();
      vif.awvalid <= 1'b0;
      vif.wvalid  <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.bready  <= 1'b0;
      vif.rready  <= 1'b0;
    endfunction

    // Present queued requests in the first cycle after a reset
    function void present_now();
      armed = 1'b0;
      in_reset = 1'b0;
      if (aw_queue.size() != 0) begin
        drive_aw(aw_queue[0]);
      end
      if (w_queue.size() != 0) begin
        vif.wvalid <= 1'b1;
        vif.wdata  <= w_queue[0].data[0];
        vif.wstrb  <= w_queue[0].strb[0];
        vif.wlast  <= (w_queue[0].len == 0);
      end
      if (ar_queue.size() != 0) begin
        drive_ar(ar_queue[0]);
      end
      vif.bready <= 1'b1;
      vif.rready <= 1'b1;
    endfunction

    function void drive_aw(ni_txn txn);
      vif.awvalid <= 1'b1;
      vif.awid <= txn.id;
      vif.awaddr <= txn.addr;
      vif.awlen <= txn.len;
      vif.awsize <= 3'd3;
      vif.awburst <= 2'b01;
      vif.awlock <= txn.lock;
      vif.awcache <= 4'(txn.serial);
      vif.awprot <= 3'(txn.serial >> 4);
      vif.awqos <= 4'(txn.serial >> 7);
    endfunction

    function void drive_ar(ni_txn txn);
      vif.arvalid <= 1'b1;
      vif.arid <= txn.id;
      vif.araddr <= txn.addr;
      vif.arlen <= txn.len;
      vif.arsize <= 3'd3;
      vif.arburst <= 2'b01;
      vif.arlock <= txn.lock;
      vif.arcache <= 4'(txn.serial);
      vif.arprot <= 3'(txn.serial >> 4);
      vif.arqos <= 4'(txn.serial >> 7);
    endfunction

    // Check responses against the oldest open transaction of the ID
    function void take_b(bit [7:0] id, bit [1:0] resp);
      ni_txn txn;
      if (!write_open.exists(id) || write_open[id].size() == 0) begin
        board.fail($sformatf("master %0d: B for ID %0h with no open write", tile, id));
        return;
      end
      txn = write_open[id].pop_front();
      if (aw_queue.size() != 0 && aw_queue[0] == txn || w_queue.size() != 0 && w_queue[0] == txn) begin
        board.fail($sformatf("master %0d: B for ID %0h before its write was sent", tile, id));
      end
      board.check_b(txn, resp);
    endfunction

    function void take_r(bit [7:0] id, bit [63:0] data, bit [1:0] resp, bit last);
      ni_txn txn;
      if (r_in_burst && id != r_burst_id) begin
        board.fail($sformatf("master %0d: R ID %0h inside a burst of ID %0h", tile, id, r_burst_id
                   ));
        return;
      end
      if (!read_open.exists(id) || read_open[id].size() == 0) begin
        board.fail($sformatf("master %0d: R for ID %0h with no open read", tile, id));
        return;
      end
      txn = read_open[id][0];
      if (!r_in_burst) begin
        r_in_burst = 1'b1;
        r_burst_id = id;
        r_beat = 0;
      end
      if (last != (r_beat == txn.len)) begin
        board.fail($sformatf(
                   "master %0d read %0d: RLAST %0d at beat %0d of %0d",
                   tile,
                   txn.serial,
                   last,
                   r_beat,
                   txn.len + 1
                   ));
      end
      board.check_r(txn, r_beat, data, resp);
      r_beat++;
      if (last || r_beat > txn.len) begin
        void'(read_open[id].pop_front());
        r_in_burst = 1'b0;
      end
    endfunction
  endclass

  // AXI slave memory of one tile
  class axi_slave;
    typedef struct {
      bit [5:0] id;
      addr_t addr;
      int len;
      int beat;
      longint due;
      bit error;
      bit exclusive;
      bit fail;
    } burst_t;

    typedef struct {
      bit [5:0] id;
      bit [1:0] resp;
      longint   due;
    } b_entry_t;

    tgt_vif_t vif;
    int tile;
    bit [7:0] memory[addr_t];
    burst_t writes[$];
    burst_t reads[$];
    b_entry_t b_pending[$];
    addr_t ar_log[$];
    addr_t aw_log[$];
    addr_t monitor[bit [5:0]];
    bit [5:0] exclusive_ids[$];
    int exclusive_passes;
    int exclusive_fails;
    int current_read;
    int error_beat_line;
    int error_beat;
    int ready_pct;
    int delay_max;
    longint cycle;
    int write_beats;
    bit in_reset;
    bit b_hold;
    bit r_hold;
    int hold_line[int];
    longint deferred_due[$];
    addr_t deferred_addr[$];
    bit [7:0] deferred_byte[$];

    function new(tgt_vif_t vif, int tile);
      this.vif = vif;
      this.tile = tile;
      ready_pct = 85;
      delay_max = 12;
      exclusive_passes = 0;
      exclusive_fails = 0;
      cycle = 0;
      write_beats = 0;
      current_read = -1;
      error_beat_line = -1;
      error_beat = 0;
      in_reset = 1'b1;
      b_hold = 1'b0;
      r_hold = 1'b0;
    endfunction

    function bit [7:0] read_byte(addr_t addr);
      if (memory.exists(addr)) begin
        return memory[addr];
      end
      return initial_byte(addr);
    endfunction

    function bit error_addr(addr_t addr);
      return int'(addr[LINE_LSB+:8]) == ERROR_LINE;
    endfunction

    // Cycles the next request to a held line is kept before it is performed
    function int held_cycles(addr_t addr);
      int line;
      int cycles;
      line = int'(addr[LINE_LSB+:8]);
      if (!hold_line.exists(line)) begin
        return 0;
      end
      cycles = hold_line[line];
      hold_line.delete(line);
      return cycles;
    endfunction

    // Perform held writes whose time has come
    function void apply_deferred();
      while (deferred_due.size() != 0 && deferred_due[0] <= cycle) begin
        memory[deferred_addr[0]] = deferred_byte[0];
        void'(deferred_due.pop_front());
        void'(deferred_addr.pop_front());
        void'(deferred_byte.pop_front());
      end
    endfunction

    // Take the handshakes that the next clock edge completes
    function void sample (bit tile_in_reset);
      burst_t burst;
      bit [1:0] b_resp;
      in_reset = tile_in_reset;
      if (in_reset) begin
        writes.delete();
        reads.delete();
        b_pending.delete();
        current_read = -1;
        return;
      end
      b_hold = vif.bvalid && !vif.bready;
      r_hold = vif.rvalid && !vif.rready;
      apply_deferred();
      if (vif.awvalid && vif.awready) begin
        burst = '{
            id: vif.awid,
            addr: vif.awaddr,
            len: vif.awlen,
            beat: 0,
            due: cycle + held_cycles(vif.awaddr),
            error: error_addr(vif.awaddr),
            exclusive: vif.awlock,
            fail: 1'b0
        };
        // Pass an exclusive write only on the monitor of its own ID
        if (vif.awlock) begin
          exclusive_ids.push_back(vif.awid);
          burst.fail = !monitor.exists(vif.awid) || (monitor[vif.awid] != vif.awaddr);
          if (burst.fail) begin
            exclusive_fails++;
          end else begin
            exclusive_passes++;
          end
        end
        // Clear every monitor of an address that is written
        if (!burst.fail) begin
          foreach (monitor[id]) begin
            if (monitor[id] == vif.awaddr) begin
              monitor.delete(id);
            end
          end
        end
        writes.push_back(burst);
        aw_log.push_back(vif.awaddr);
      end
      if (vif.wvalid && vif.wready) begin
        write_beats++;
        if (writes.size() == 0) begin
          $error("slave %0d: W beat without a write", tile);
        end else begin
          if (!writes[0].error && !writes[0].fail) begin
            for (int b = 0; b < 8; b++) begin
              if (vif.wstrb[b] && writes[0].due > cycle) begin
                deferred_due.push_back(writes[0].due);
                deferred_addr.push_back(writes[0].addr + addr_t'(writes[0].beat * 8 + b));
                deferred_byte.push_back(vif.wdata[b*8+:8]);
              end else if (vif.wstrb[b]) begin
                memory[writes[0].addr+addr_t'(writes[0].beat*8+b)] = vif.wdata[b*8+:8];
              end
            end
          end
          if (vif.wlast != (writes[0].beat == writes[0].len)) begin
            $error("slave %0d: WLAST %0d at beat %0d of %0d", tile, vif.wlast, writes[0].beat,
                   writes[0].len + 1);
          end
          writes[0].beat++;
          if (vif.wlast) begin
            if (writes[0].error) begin
              b_resp = 2'b10;
            end else if (writes[0].exclusive && !writes[0].fail) begin
              b_resp = 2'b01;
            end else begin
              b_resp = 2'b00;
            end
            b_pending.push_back(
                '{id: writes[0].id, resp: b_resp,
                due: ((writes[0].due > cycle) ? writes[0].due : cycle) + $urandom_range(delay_max)
                });
            void'(writes.pop_front());
          end
        end
      end
      if (vif.bvalid && vif.bready) begin
        b_pending.delete(0);
      end
      if (vif.arvalid && vif.arready) begin
        burst = '{
            id: vif.arid,
            addr: vif.araddr,
            len: vif.arlen,
            beat: 0,
            due: cycle + held_cycles(vif.araddr) + $urandom_range(delay_max),
            error: error_addr(vif.araddr),
            exclusive: vif.arlock,
            fail: 1'b0
        };
        if (vif.arlock) begin
          monitor[vif.arid] = vif.araddr;
          exclusive_ids.push_back(vif.arid);
        end
        reads.push_back(burst);
        ar_log.push_back(vif.araddr);
      end
      if (vif.rvalid && vif.rready) begin
        reads[current_read].beat++;
        if (reads[current_read].beat > reads[current_read].len) begin
          reads.delete(current_read);
        end
        current_read = -1;
      end
    endfunction

    // Drive the next cycle
    function void drive();
      int pick;
      cycle++;
      if (in_reset) begin
        vif.awready <= 1'b0;
        vif.wready  <= 1'b0;
        vif.bvalid  <= 1'b0;
        vif.arready <= 1'b0;
        vif.rvalid  <= 1'b0;
        return;
      end
      vif.awready <= ($urandom_range(99) < ready_pct);
      vif.wready  <= (writes.size() != 0) && ($urandom_range(99) < ready_pct);
      vif.arready <= ($urandom_range(99) < ready_pct);
      if (!b_hold) begin
        vif.bvalid <= 1'b0;
        pick = -1;
        foreach (b_pending[i]) begin
          if (b_pending[i].due <= cycle && pick < 0) begin
            pick = i;
          end
        end
        if (pick >= 0) begin
          b_entry_t entry;
          entry = b_pending[pick];
          b_pending.delete(pick);
          b_pending.push_front(entry);
          vif.bvalid <= 1'b1;
          vif.bid <= entry.id;
          vif.bresp <= entry.resp;
        end
      end
      if (!r_hold) begin
        vif.rvalid <= 1'b0;
        current_read = -1;
        // Interleave bursts of different IDs
        for (int attempt = 0; attempt < 4 && current_read < 0 && reads.size() != 0; attempt++) begin
          pick = $urandom_range(reads.size() - 1);
          if (reads[pick].due <= cycle && first_of_id(pick)) begin
            current_read = pick;
          end
        end
        if (current_read >= 0) begin
          bit [63:0] data;
          for (int b = 0; b < 8; b++) begin
            data[b*8+:8] =
                read_byte(reads[current_read].addr + addr_t'(reads[current_read].beat * 8 + b));
          end
          vif.rvalid <= 1'b1;
          vif.rid <= reads[current_read].id;
          if (reads[current_read].error || beat_error(reads[current_read])) begin
            vif.rdata <= 64'h0;
            vif.rresp <= 2'b10;
          end else begin
            vif.rdata <= data;
            vif.rresp <= reads[current_read].exclusive ? 2'b01 : 2'b00;
          end
          vif.rlast <= (reads[current_read].beat == reads[current_read].len);
        end
      end
    endfunction

    // Fail one chosen beat of reads to one line
    function bit beat_error(burst_t burst);
      return int'(burst.addr[LINE_LSB+:8]) == error_beat_line && burst.beat == error_beat;
    endfunction

    // Keep bursts of one ID in order
    function bit first_of_id(int index);
      for (int i = 0; i < index; i++) begin
        if (reads[i].id == reads[index].id) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction
  endclass

  // APB master of one tile
  class apb_driver;
    apb_vif_t vif;

    function new(apb_vif_t vif);
      this.vif = vif;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      vif.paddr <= '0;
      vif.pwdata <= '0;
    endfunction

    task access (bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                 output bit error);
      @(posedge vif.clk);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= wdata;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do begin
        @(posedge vif.clk);
      end while (!vif.pready);
      rdata = vif.prdata;
      error = vif.pslverr;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
    endtask
  endclass

  typedef struct {
    flit_kind_e      kind;
    bit              poison;
    bit [FLIT_W-1:0] data;
  } tb_flit_t;

  typedef enum int {
    FAULT_NONE,
    FAULT_DROP,
    FAULT_POISON,
    FAULT_TRUNCATE,
    FAULT_DELAY,
    FAULT_NOTICE
  } fault_e;

  // VCs the network delivers on
  typedef enum int {
    VC_ANY,
    VC_NORMAL,
    VC_RECOVERY
  } vc_choice_e;

  typedef struct {
    longint due;
    bit [VC_W-1:0] vc;
  } credit_due_t;

  // Packet inside the network model
  class net_packet;
    tb_flit_t flits[$];
    head_t head;
    int src;
    int dst;
    bit mclass;
    longint due;
    int sent;
  endclass

  // Fault for the next packets that match
  class fault_rule;
    int src;
    int dst;
    int mclass;
    int write;
    fault_e fault;
    int delay;
    resp_e notice_resp;
    int count;

    function new(int src, int dst, int mclass, int write, fault_e fault, int delay = 0,
                 resp_e notice_resp = RESP_DECERR, int count = 1);
      this.src = src;
      this.dst = dst;
      this.mclass = mclass;
      this.write = write;
      this.fault = fault;
      this.delay = delay;
      this.notice_resp = notice_resp;
      this.count = count;
    endfunction
  endclass

  // Network between the NIs: random latency, reordering and faults
  class net_model;
    flit_vif_t inject[NT];
    credit_vif_t inject_credit[NT];
    flit_vif_t eject[NT];
    credit_vif_t eject_credit[NT];
    scoreboard board;
    tb_flit_t assembly[NT][NVC][$];
    int inject_used[NT][NVC];
    credit_due_t credit_queue[NT][$];
    bit credit_hold[NT];
    net_packet waiting[NT][$];
    net_packet on_vc[NT][NVC];
    int eject_credits[NT][NVC];
    ni_txn request_txn[NT][2][64];
    int request_generation[NT][2][64];
    fault_rule rules[$];
    longint cycle;
    int latency_min;
    int latency_max;
    int drop_pct;
    int poison_pct;
    int truncate_pct;
    int delay_pct;
    int delay_cycles;
    int notice_pct;
    vc_choice_e vc_choice;
    int timeout;
    int packets;
    int faults;
    int flits;

    function new(scoreboard board);
      this.board = board;
      latency_min = 2;
      latency_max = 40;
      drop_pct = 0;
      poison_pct = 0;
      truncate_pct = 0;
      delay_pct = 0;
      delay_cycles = 0;
      notice_pct = 0;
      vc_choice = VC_ANY;
      timeout = 4096;
      packets = 0;
      faults = 0;
      flits = 0;
      cycle = 0;
      reset();
    endfunction

    // Lose everything, as a mesh reset does
    function void reset();
      for (int n = 0; n < NT; n++) begin
        credit_queue[n].delete();
        waiting[n].delete();
        for (int v = 0; v < NVC; v++) begin
          assembly[n][v].delete();
          inject_used[n][v] = 0;
          on_vc[n][v] = null;
          eject_credits[n][v] = vc_depth(VC_W'(v), NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH);
        end
      end
    endfunction

    function int tile_of(coord_t where);
      return int'(where.y) * MESH_X + int'(where.x);
    endfunction

    function bit [63:0] chunk(net_packet packet, int index);
      if (index / CHUNKS >= packet.flits.size()) begin
        return '0;
      end
      return packet.flits[index/CHUNKS].data[(index%CHUNKS)*64+:64];
    endfunction

    function void drive_idle();
      for (int n = 0; n < NT; n++) begin
        inject_credit[n].msg <= '{op: CREDIT_NONE, vc: '0};
        eject[n].valid <= 1'b0;
      end
    endfunction

    // Take what the NIs present in the middle of a mesh cycle
    function void sample (bit mesh_in_reset);
      if (mesh_in_reset) begin
        reset();
        return;
      end
      for (int n = 0; n < NT; n++) begin
        take_inject(n);
        take_eject_credit(n);
      end
    endfunction

    // Drive credits and flits for the next mesh cycle
    function void drive(bit mesh_in_reset);
      cycle++;
      if (mesh_in_reset) begin
        drive_idle();
        return;
      end
      for (int n = 0; n < NT; n++) begin
        return_inject_credit(n);
        drive_eject(n);
      end
    endfunction

    function void take_inject(int n);
      tb_flit_t flit;
      int vc;
      if (!inject[n].valid) begin
        return;
      end
      vc = int'(inject[n].sb.vc);
      flits++;
      if (vc_is_recovery(inject[n].sb.vc, NUM_VC, NUM_RVC) || vc >= NVC) begin
        board.fail($sformatf("NI %0d injected on VC %0d, which is not a normal VC", n, vc));
        return;
      end
      if (inject_used[n][vc] >= VC_DEPTH) begin
        board.fail($sformatf("NI %0d overran the credits of VC %0d", n, vc));
      end
      inject_used[n][vc]++;
      credit_queue[n].push_back('{due: cycle + longint'($urandom_range(4, 1)), vc: VC_W'(vc)});
      flit = '{kind: inject[n].sb.kind, poison: inject[n].sb.poison, data: inject[n].data};
      if (assembly[n][vc].size() == 0 && !is_head(flit.kind)) begin
        board.fail($sformatf("NI %0d VC %0d: packet starts without a head", n, vc));
      end
      if (assembly[n][vc].size() != 0 && is_head(flit.kind)) begin
        board.fail($sformatf("NI %0d VC %0d: head inside a packet", n, vc));
      end
      assembly[n][vc].push_back(flit);
      if (is_tail(flit.kind)) begin
        net_packet packet;
        packet = new();
        packet.flits = assembly[n][vc];
        assembly[n][vc].delete();
        packet.head = head_t'(packet.flits[0].data[63:0]);
        packet.src = n;
        packet.dst = tile_of(packet.head.dst);
        packet.mclass = packet.head.mclass;
        if (vc_class(VC_W'(vc), NUM_VC, NUM_RVC) != packet.mclass) begin
          board.fail($sformatf("NI %0d: class %0d packet on VC %0d", n, packet.mclass, vc));
        end
        route(packet);
      end
    endfunction

    function void return_inject_credit(int n);
      int pick;
      pick = -1;
      // Withhold every credit of a stalled tile
      if (credit_hold[n]) begin
        inject_credit[n].msg <= '{op: CREDIT_NONE, vc: '0};
        return;
      end
      foreach (credit_queue[n][i]) begin
        if (credit_queue[n][i].due <= cycle) begin
          pick = i;
          break;
        end
      end
      if (pick >= 0) begin
        inject_credit[n].msg <= '{op: CREDIT_RETURN, vc: credit_queue[n][pick].vc};
        inject_used[n][credit_queue[n][pick].vc]--;
        credit_queue[n].delete(pick);
      end else begin
        inject_credit[n].msg <= '{op: CREDIT_NONE, vc: '0};
      end
    endfunction

    function void take_eject_credit(int n);
      int vc;
      if (eject_credit[n].msg.op == CREDIT_RETURN) begin
        vc = int'(eject_credit[n].msg.vc);
        eject_credits[n][vc]++;
        if (eject_credits[n][vc] > vc_depth(VC_W'(vc), NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH)) begin
          board.fail($sformatf("NI %0d returned too many credits on VC %0d", n, vc));
        end
      end else if (eject_credit[n].msg.op != CREDIT_NONE) begin
        board.fail($sformatf("NI %0d sent credit op %0d", n, eject_credit[n].msg.op));
      end
    endfunction

    // Count the ejection credits the network holds for a group of VCs
    function int credits_held(int n, bit mclass, bit recovery);
      int total;
      total = 0;
      for (int v = 0; v < NVC; v++) begin
        if (vc_class(
                VC_W'(v), NUM_VC, NUM_RVC
            ) == mclass && vc_is_recovery(
                VC_W'(v), NUM_VC, NUM_RVC
            ) == recovery) begin
          total += eject_credits[n][v];
        end
      end
      return total;
    endfunction

    // Check that every ejection credit has come back
    function void check_credits_home();
      int depth;
      for (int n = 0; n < NT; n++) begin
        for (int v = 0; v < NVC; v++) begin
          depth = vc_depth(VC_W'(v), NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH);
          if (eject_credits[n][v] != depth) begin
            board.fail($sformatf(
                       "NI %0d holds %0d of %0d credits of VC %0d",
                       n,
                       depth - eject_credits[n][v],
                       depth,
                       v
                       ));
          end
        end
      end
    endfunction

    // Start waiting packets on free VCs, then send one flit
    function void drive_eject(int n);
      int candidates[$];
      int pick;
      int vc;
      for (int i = 0; i < waiting[n].size(); i++) begin
        if (waiting[n][i].due <= cycle) begin
          vc = free_vc(n, waiting[n][i].mclass);
          if (vc >= 0) begin
            on_vc[n][vc] = waiting[n][i];
            waiting[n].delete(i);
            i--;
          end
        end
      end
      for (int v = 0; v < NVC; v++) begin
        if (on_vc[n][v] != null && eject_credits[n][v] > 0) begin
          candidates.push_back(v);
        end
      end
      if (candidates.size() == 0) begin
        eject[n].valid <= 1'b0;
        return;
      end
      pick = candidates[$urandom_range(candidates.size()-1)];
      eject[n].valid <= 1'b1;
      eject[n].sb <= '{
          kind: on_vc[n][pick].flits[on_vc[n][pick].sent].kind,
          vc: VC_W'(pick),
          poison: on_vc[n][pick].flits[on_vc[n][pick].sent].poison
      };
      eject[n].data <= on_vc[n][pick].flits[on_vc[n][pick].sent].data;
      eject_credits[n][pick]--;
      on_vc[n][pick].sent++;
      if (on_vc[n][pick].sent == on_vc[n][pick].flits.size()) begin
        on_vc[n][pick] = null;
      end
    endfunction

    function int free_vc(int n, bit mclass);
      int free[$];
      bit recovery;
      for (int v = 0; v < NVC; v++) begin
        recovery = vc_is_recovery(VC_W'(v), NUM_VC, NUM_RVC);
        if (vc_class(
                VC_W'(v), NUM_VC, NUM_RVC
            ) == mclass && on_vc[n][v] == null && !(vc_choice == VC_NORMAL && recovery) &&
                !(vc_choice == VC_RECOVERY && !recovery)) begin
          free.push_back(v);
        end
      end
      if (free.size() == 0) begin
        return -1;
      end
      return free[$urandom_range(free.size()-1)];
    endfunction

    // Find the open transaction a packet belongs to
    // A response is tied to its request by tag, because a line can be reused
    // while a late response to its old transaction is still in the network.
    function ni_txn owner(net_packet packet);
      ni_txn txn;
      if (packet.mclass == 1'b0) begin
        return request_txn[packet.src][packet.head.ret.write][packet.head.ret.tag];
      end
      txn = request_txn[packet.dst][packet.head.ret.write][packet.head.ret.tag];
      if (txn == null || txn.done ||
          request_generation[packet.dst][packet.head.ret.write][packet.head.ret.tag] !=
          int'(packet.head.ret.epoch)) begin
        return null;
      end
      return txn;
    endfunction

    // Pick a fault for a finished packet
    function void route(net_packet packet);
      fault_e fault;
      int delay;
      resp_e notice_resp;
      ni_txn txn;
      packets++;
      if (packet.mclass == 1'b0) begin
        txn = board.find(packet.src, addr_t'(chunk(packet, 1)), packet.head.ret.write);
        request_txn[packet.src][packet.head.ret.write][packet.head.ret.tag] = txn;
        request_generation[packet.src][packet.head.ret.write][packet.head.ret.tag] =
            int'(packet.head.ret.epoch);
        if (txn != null) begin
          txn.tag = int'(packet.head.ret.tag);
          txn.generation = int'(packet.head.ret.epoch);
        end
      end
      fault = FAULT_NONE;
      delay = 0;
      notice_resp = RESP_DECERR;
      foreach (rules[i]) begin
        if ((rules[i].src < 0 || rules[i].src == packet.src) &&
            (rules[i].dst < 0 || rules[i].dst == packet.dst) &&
            (rules[i].mclass < 0 || rules[i].mclass == int'(packet.mclass)) &&
            (rules[i].write < 0 || rules[i].write == int'(packet.head.ret.write)) &&
            packet.head.ptype == PKT_DATA) begin
          fault = rules[i].fault;
          delay = rules[i].delay;
          notice_resp = rules[i].notice_resp;
          rules[i].count--;
          if (rules[i].count == 0) begin
            rules.delete(i);
          end
          break;
        end
      end
      if (fault == FAULT_NONE && packet.head.ptype == PKT_DATA) begin
        int roll;
        roll = $urandom_range(999);
        if (roll < drop_pct) begin
          fault = FAULT_DROP;
        end else if (roll < drop_pct + poison_pct) begin
          fault = FAULT_POISON;
        end else if (roll < drop_pct + poison_pct + truncate_pct) begin
          fault = FAULT_TRUNCATE;
        end else if (roll < drop_pct + poison_pct + truncate_pct + delay_pct) begin
          fault = FAULT_DELAY;
          delay = delay_cycles;
        end else if (roll < drop_pct + poison_pct + truncate_pct + delay_pct + notice_pct &&
                     packet.mclass == 1'b0) begin
          fault = FAULT_NOTICE;
          notice_resp = ($urandom_range(1) != 0) ? RESP_DECERR : RESP_SLVERR;
        end
      end
      if (fault == FAULT_NOTICE && packet.mclass != 1'b0) begin
        fault = FAULT_DROP;
      end
      if (fault == FAULT_TRUNCATE && packet.flits.size() < 2) begin
        fault = FAULT_POISON;
      end
      packet.due = cycle + longint'($urandom_range(latency_max, latency_min));
      if (fault != FAULT_NONE) begin
        faults++;
        txn = owner(packet);
        $display("[%0d] %s on class %0d packet %0d to %0d, tag %0d, %0d flits, transaction %0d",
                 cycle, fault.name(), packet.mclass, packet.src, packet.dst, packet.head.ret.tag,
                 packet.flits.size(), (txn != null) ? txn.serial : -1);
        if (txn != null) begin
          expect_fault(txn, fault, delay, notice_resp, packet);
        end
      end
      case (fault)
        FAULT_DROP: begin
          return;
        end
        FAULT_POISON: begin
          packet.flits[$urandom_range(packet.flits.size()-1)].poison = 1'b1;
        end
        FAULT_TRUNCATE: begin
          int keep;
          keep = $urandom_range(packet.flits.size() - 1, 1);
          while (packet.flits.size() > keep) begin
            void'(packet.flits.pop_back());
          end
          packet.flits.push_back('{kind: FLIT_TAIL, poison: 1'b1, data: '0});
        end
        FAULT_DELAY: begin
          packet.due += longint'(delay);
        end
        FAULT_NOTICE: begin
          net_packet notice;
          head_t head;
          notice = new();
          head = '0;
          head.dst = packet.head.src;
          head.src = packet.head.dst;
          head.mclass = 1'b1;
          head.ptype = PKT_NOTICE;
          head.ret = packet.head.ret;
          head = with_stamp(head, head_stamp(packet.head));
          head.resp = notice_resp;
          notice.flits.push_back('{kind: FLIT_SINGLE, poison: 1'b0, data: FLIT_W'(head)});
          notice.head = head;
          notice.src = packet.dst;
          notice.dst = packet.src;
          notice.mclass = 1'b1;
          notice.due = packet.due;
          packet = notice;
        end
        default: begin
        end
      endcase
      waiting[packet.dst].push_back(packet);
    endfunction

    // Set the response a fault must produce
    function void expect_fault(ni_txn txn, fault_e fault, int delay, resp_e notice_resp,
                               net_packet packet);
      case (fault)
        FAULT_NOTICE: begin
          txn.allowed = (notice_resp == RESP_DECERR) ? ALLOW_DECERR : ALLOW_SLVERR;
        end
        FAULT_DELAY: begin
          if (delay > timeout + 200) begin
            txn.allowed = ALLOW_SLVERR;
          end else if (delay + latency_max + 400 > timeout) begin
            txn.allowed |= ALLOW_SLVERR;
          end
        end
        default: begin
          txn.allowed = ALLOW_SLVERR;
        end
      endcase
      txn.uncertain = 1'b1;
    endfunction
  endclass

endpackage
