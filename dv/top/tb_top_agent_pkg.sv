// Top testbench port agents

package tb_top_agent_pkg;
  import tb_top_pkg::*;

  typedef virtual tb_top_tile_if #(.ADDR_W(ADDR_W)) tile_vif_t;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // AXI4 master on one initiator port
  class axi_master;
    int            tile;
    tile_vif_t     vif;
    top_scoreboard scoreboard;

    // Traffic shape
    int unsigned   aw_gap_percent = 20;
    int unsigned   w_gap_percent = 20;
    int unsigned   ar_gap_percent = 20;
    int unsigned   bready_percent = 70;
    int unsigned   rready_percent = 70;
    bit            w_may_lead = 1;

    // Start no W burst while set; a burst already started runs to its WLAST
    bit            w_hold;

    axi_txn        aw_queue[$];
    axi_txn        w_queue[$];
    axi_txn        ar_queue[$];
    axi_txn        aw_current;
    axi_txn        w_current;
    axi_txn        ar_current;
    int            w_beat;
    bit            w_owed;
    bit            aw_presented[axi_txn];

    bit            in_reset = 1;
    bit            b_owed;
    bit            r_owed;
    bit            r_in_burst;
    longint        last_b_cycle;
    longint        first_aw_tile_cycle = -1;
    longint        tile_cycle;

    function new(int tile, tile_vif_t vif, top_scoreboard scoreboard);
      this.tile = tile;
      this.vif = vif;
      this.scoreboard = scoreboard;
    endfunction

    function void send(axi_txn txn);
      scoreboard.queued(txn);
      if (txn.write) begin
        aw_queue.push_back(txn);
        w_queue.push_back(txn);
      end else begin
        ar_queue.push_back(txn);
      end
    endfunction

    function int waiting();
      return aw_queue.size() + ar_queue.size() + (aw_current != null) + (ar_current != null) +
          (w_current != null) + w_queue.size();
    endfunction

    function void fail(string text);
      scoreboard.fail($sformatf("tile %0d initiator: %s", tile, text));
    endfunction

    // Forget everything when the tile is reset
    function void enter_reset();
      foreach (aw_queue[i]) scoreboard.dropped(aw_queue[i]);
      foreach (ar_queue[i]) scoreboard.dropped(ar_queue[i]);
      if (aw_current != null) scoreboard.dropped(aw_current);
      if (ar_current != null) scoreboard.dropped(ar_current);
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
      aw_current = null;
      w_current = null;
      ar_current = null;
      w_owed = 0;
      aw_presented.delete();
      b_owed = 0;
      r_owed = 0;
      r_in_burst = 0;
      scoreboard.source_reset(tile);
    endfunction

    // Observe handshakes at the rising edge
    function void sample();
      bit mesh_reset;
      tile_cycle++;
      if (!vif.rst_n) begin
        in_reset = 1;
        return;
      end
      in_reset = 0;
      mesh_reset = vif.mesh_in_reset;

      // Check that no response starts during a mesh reset
      if (mesh_reset && vif.s_bvalid && !b_owed) fail("B raised during a mesh reset");
      if (mesh_reset && vif.s_rvalid && !r_owed && !r_in_burst) fail("R burst started during a mesh reset");
      b_owed = vif.s_bvalid && !vif.s_bready;
      r_owed = vif.s_rvalid && !vif.s_rready;

      if (aw_current != null && vif.s_awvalid && vif.s_awready) begin
        scoreboard.request_accepted(aw_current);
        aw_current = null;
      end
      if (ar_current != null && vif.s_arvalid && vif.s_arready) begin
        scoreboard.request_accepted(ar_current);
        ar_current = null;
      end
      if (w_current != null && vif.s_wvalid && vif.s_wready) begin
        if (vif.s_wstrb !== w_current.wstrb[w_beat] || vif.s_wdata !== w_current.wdata[w_beat] ||
            vif.s_wlast !== (w_beat == w_current.beats() - 1))
          fail($sformatf("W beat %0d of %s left the testbench changed", w_beat, w_current.describe()));
        w_owed = 0;
        w_current.w_beats_sent++;
        w_beat++;
        if (w_beat == w_current.beats()) w_current = null;
      end
      if (vif.s_bvalid && vif.s_bready) begin
        scoreboard.got_b(tile, vif.s_bid, vif.s_bresp);
        last_b_cycle = tile_cycle;
      end
      if (vif.s_rvalid && vif.s_rready) begin
        if ($isunknown({vif.s_rid, vif.s_rresp, vif.s_rlast})) fail("R with unknown control");
        scoreboard.got_r(tile, vif.s_rid, vif.s_rdata, vif.s_rresp, vif.s_rlast);
        r_in_burst = !vif.s_rlast;
      end
      scoreboard.check_open(tile);
    endfunction

    // Drive the channels after the falling edge
    function void drive();
      if (!vif.rst_n) begin
        if (!in_reset) enter_reset();
        in_reset = 1;
        vif.s_awvalid = 0;
        vif.s_wvalid = 0;
        vif.s_arvalid = 0;
        vif.s_bready = 0;
        vif.s_rready = 0;
        return;
      end

      // AXI allows VALID only from the edge after reset has ended
      if (in_reset) return;

      if (aw_current == null && aw_queue.size() != 0 && !chance(aw_gap_percent)) begin
        aw_current = aw_queue.pop_front();
        aw_presented[aw_current] = 1;
        if (first_aw_tile_cycle < 0) first_aw_tile_cycle = tile_cycle;
      end
      vif.s_awvalid = aw_current != null;
      if (aw_current != null) begin
        vif.s_awid = aw_current.id;
        vif.s_awaddr = aw_current.addr;
        vif.s_awlen = aw_current.len;
        vif.s_awsize = aw_current.size;
        vif.s_awburst = aw_current.burst;
        vif.s_awlock = aw_current.lock;
        vif.s_awcache = aw_current.cache;
        vif.s_awprot = aw_current.prot;
        vif.s_awqos = aw_current.qos;
      end

      // W data may lead its AW, but only in AW order
      if (w_current == null && w_queue.size() != 0 && !w_hold && !chance(w_gap_percent)) begin
        if (w_may_lead || aw_presented.exists(w_queue[0])) begin
          w_current = w_queue.pop_front();
          w_beat = 0;
        end
      end
      if (w_current != null) begin
        if (!w_owed && chance(w_gap_percent)) begin
          vif.s_wvalid = 0;
        end else begin
          w_owed = 1;
          vif.s_wvalid = 1;
          vif.s_wdata = w_current.wdata[w_beat];
          vif.s_wstrb = w_current.wstrb[w_beat];
          vif.s_wlast = w_beat == w_current.beats() - 1;
        end
      end else begin
        vif.s_wvalid = 0;
      end

      if (ar_current == null && ar_queue.size() != 0 && !chance(ar_gap_percent)) begin
        ar_current = ar_queue.pop_front();
      end
      vif.s_arvalid = ar_current != null;
      if (ar_current != null) begin
        vif.s_arid = ar_current.id;
        vif.s_araddr = ar_current.addr;
        vif.s_arlen = ar_current.len;
        vif.s_arsize = ar_current.size;
        vif.s_arburst = ar_current.burst;
        vif.s_arlock = ar_current.lock;
        vif.s_arcache = ar_current.cache;
        vif.s_arprot = ar_current.prot;
        vif.s_arqos = ar_current.qos;
      end

      vif.s_bready = chance(bready_percent);
      vif.s_rready = chance(rready_percent);
    endfunction
  endclass

  // Response waiting at a target port
  class slave_response;
    bit [5:0]  id;
    bit        write;
    bit [1:0]  resp[];
    bit [63:0] data[];
    int        beat;
    longint    ready_cycle;
    axi_txn    txn;
    bit        old_epoch;
    landed_write performed;
    axi_txn    performed_shape;
  endclass

  // AXI4 slave memory on one target port
  class axi_slave;
    int            tile;
    tile_vif_t     vif;
    top_scoreboard scoreboard;

    // Response shape
    int unsigned   awready_percent = 80;
    int unsigned   wready_percent = 80;
    int unsigned   arready_percent = 80;
    int unsigned   latency_min = 0;
    int unsigned   latency_max = 20;
    bit            interleave = 1;
    int unsigned   stall_cycles = 0;

    // Write memory at the B handshake instead of when the data has arrived,
    // as a slave with a write buffer does
    bit            write_at_response = 0;

    bit [7:0]      memory[addr_t];
    int unsigned   fifo_count;
    landed_write   aw_waiting[$];
    bit [63:0]     w_data[$];
    bit [7:0]      w_strb[$];
    bit            w_last[$];
    slave_response pending[$];
    slave_response held[$];
    int unsigned   hold_writes;
    landed_write   held_writes[$];
    slave_response b_current;
    slave_response r_current;
    bit            id_busy[64];
    bit            id_old[64];
    int unsigned   stall_count;

    bit            in_reset = 1;
    bit            in_mesh_reset;
    bit            aw_owed;
    bit            ar_owed;
    bit            w_owed;
    longint        cycle;
    int            late_released;

    function new(int tile, tile_vif_t vif, top_scoreboard scoreboard);
      this.tile = tile;
      this.vif = vif;
      this.scoreboard = scoreboard;
      fifo_count = 1;
    endfunction

    function void fail(string text);
      scoreboard.fail($sformatf("tile %0d target: %s", tile, text));
    endfunction

    function bit [7:0] read_byte(addr_t addr);
      if (memory.exists(addr)) return memory[addr];
      return pattern_byte(addr);
    endfunction

    function bit burst_open();
      return aw_waiting.size() != 0 || w_data.size() != 0;
    endfunction

    function int busy();
      return pending.size() + held.size() + aw_waiting.size() + w_data.size() + (b_current != null) +
          (r_current != null);
    endfunction

    // Requests issued before a mesh reset may reuse their IDs afterwards
    function void mesh_reset_seen();
      for (int i = 0; i < 64; i++) begin
        id_old[i] = id_busy[i];
        id_busy[i] = 0;
      end
      foreach (pending[i]) pending[i].old_epoch = 1;
      foreach (held[i]) held[i].old_epoch = 1;
      if (b_current != null) b_current.old_epoch = 1;
      if (r_current != null) r_current.old_epoch = 1;
    endfunction

    // Drop all state when the tile is reset
    function void enter_reset();
      aw_waiting.delete();
      w_data.delete();
      w_strb.delete();
      w_last.delete();
      pending.delete();
      held.delete();
      held_writes.delete();
      b_current = null;
      r_current = null;
      foreach (id_busy[i]) id_busy[i] = 0;
      foreach (id_old[i]) id_old[i] = 0;
      aw_owed = 0;
      ar_owed = 0;
      w_owed = 0;
      stall_count = 0;
    endfunction

    function void release_held();
      foreach (held[i]) begin
        held[i].ready_cycle = cycle;
        pending.push_back(held[i]);
        late_released++;
      end
      held.delete();
    endfunction

    function void claim_id(bit [5:0] id);
      if (id_busy[id]) fail($sformatf("ID %0d reused while outstanding", id));
      id_busy[id] = 1;
    endfunction

    function void schedule(slave_response response, area_e area);
      response.ready_cycle = cycle + longint'($urandom_range(latency_min, latency_max));
      if (area == AREA_SILENT) held.push_back(response);
      else pending.push_back(response);
    endfunction

    // Complete writes whose data has all arrived
    function void match_writes();
      while (aw_waiting.size() != 0) begin
        landed_write seen = aw_waiting[0];
        int beats = int'(seen.len) + 1;
        int last_at = -1;
        foreach (w_last[i]) begin
          if (w_last[i]) begin
            last_at = i;
            break;
          end
        end
        if (last_at < 0 && w_data.size() < beats) return;
        if (last_at != beats - 1) begin
          fail($sformatf("WLAST on beat %0d of a %0d-beat write to %h", last_at, beats, seen.addr));
          if (last_at < 0) last_at = beats - 1;
        end
        void'(aw_waiting.pop_front());
        for (int k = 0; k <= last_at; k++) begin
          seen.data.push_back(w_data.pop_front());
          seen.strb.push_back(w_strb.pop_front());
          void'(w_last.pop_front());
        end
        while (seen.data.size() < beats) begin
          seen.data.push_back('0);
          seen.strb.push_back('0);
        end

        // Keep a held write unperformed and unanswered until its release
        if (hold_writes != 0) begin
          hold_writes--;
          held_writes.push_back(seen);
          continue;
        end
        perform_write(seen);
      end
    endfunction

    // Perform a write whose data has all arrived, and answer it
    function void perform_write(landed_write seen);
      int beats = int'(seen.len) + 1;
      slave_response response;
      area_e area;
      axi_txn probe;

      // Perform it
      probe = new();
      probe.addr = seen.addr;
      probe.len = seen.len;
      probe.size = seen.size;
      probe.burst = seen.burst;
      for (int k = 0; k < beats; k++) begin
        if ((seen.strb[k] & ~probe.lanes(k)) != 0) begin
          fail($sformatf("WSTRB %b outside the lanes %b of beat %0d at %h", seen.strb[k], probe.lanes(k), k,
                         seen.addr));
        end
      end
      response = new();
      if (write_at_response) begin
        response.performed = seen;
        response.performed_shape = probe;
      end else begin
        store(seen, probe);
      end

      // Answer it
      area = area_of(seen.addr);
      response.id = seen.id;
      response.write = 1;
      response.resp = new[1];
      response.resp[0] = OKAY;
      if (area == AREA_SLVERR || area == AREA_DECERR) begin
        for (int k = 0; k < beats; k++) begin
          if (probe.beat_addr(k)[ERROR_BIT]) response.resp[0] = area == AREA_SLVERR ? SLVERR : DECERR;
        end
      end
      response.txn = scoreboard.write_landed(seen);
      schedule(response, area);
    endfunction

    // Write the enabled lanes of every beat into memory
    // The burst shape comes from the caller, because a new object here would
    // take a value from the thread's random generator and change other tests.
    function void store(landed_write seen, axi_txn shape);
      for (int k = 0; k < shape.beats(); k++) begin
        addr_t base = shape.beat_addr(k) & ~addr_t'(BUS_MASK);
        for (int lane = 0; lane < BUS_BYTES; lane++) begin
          if (seen.strb[k][lane]) memory[base+addr_t'(lane)] = seen.data[k][lane*8+:8];
        end
      end
    endfunction

    // Perform the held writes now, in the order they arrived, and answer them
    function void release_held_writes();
      foreach (held_writes[i]) begin
        held_writes[i].aw_cycle = tb_clock::mesh_cycle;
        perform_write(held_writes[i]);
        late_released++;
      end
      held_writes.delete();
    endfunction

    // Observe handshakes at the rising edge
    function void sample();
      bit mesh_reset;
      cycle++;
      if (!vif.rst_n) begin
        if (!in_reset) enter_reset();
        in_reset = 1;
        return;
      end
      in_reset = 0;
      mesh_reset = vif.mesh_in_reset;
      if (mesh_reset && !in_mesh_reset) mesh_reset_seen();
      in_mesh_reset = mesh_reset;

      // Allow no new request during a mesh reset, only the end of a started burst
      if (mesh_reset && vif.m_awvalid && !aw_owed) fail("AWVALID raised during a mesh reset");
      if (mesh_reset && vif.m_arvalid && !ar_owed) fail("ARVALID raised during a mesh reset");
      if (mesh_reset && vif.m_wvalid && !w_owed && !burst_open()) fail("W burst started during a mesh reset");
      aw_owed = vif.m_awvalid && !vif.m_awready;
      ar_owed = vif.m_arvalid && !vif.m_arready;
      w_owed = vif.m_wvalid && !vif.m_wready;

      if (vif.m_awvalid && vif.m_awready) begin
        landed_write seen = new();
        if ($isunknown({vif.m_awid, vif.m_awaddr, vif.m_awlen, vif.m_awsize, vif.m_awburst}))
          fail("AW with unknown fields");
        seen.tile = tile;
        seen.id = vif.m_awid;
        seen.addr = vif.m_awaddr;
        seen.len = vif.m_awlen;
        seen.size = vif.m_awsize;
        seen.burst = vif.m_awburst;
        seen.lock = vif.m_awlock;
        seen.cache = vif.m_awcache;
        seen.prot = vif.m_awprot;
        seen.qos = vif.m_awqos;
        seen.aw_cycle = tb_clock::mesh_cycle;
        claim_id(seen.id);
        aw_waiting.push_back(seen);
        stall_count = 0;
      end
      if (vif.m_wvalid && vif.m_wready) begin
        if ($isunknown({vif.m_wstrb, vif.m_wlast})) fail("W with unknown strobes or WLAST");
        w_data.push_back(vif.m_wdata);
        w_strb.push_back(vif.m_wstrb);
        w_last.push_back(vif.m_wlast);
      end
      match_writes();

      if (vif.m_arvalid && vif.m_arready) begin
        landed_read seen = new();
        slave_response response;
        axi_txn probe = new();
        area_e area;
        if ($isunknown({vif.m_arid, vif.m_araddr, vif.m_arlen, vif.m_arsize, vif.m_arburst}))
          fail("AR with unknown fields");
        seen.tile = tile;
        seen.id = vif.m_arid;
        seen.addr = vif.m_araddr;
        seen.len = vif.m_arlen;
        seen.size = vif.m_arsize;
        seen.burst = vif.m_arburst;
        seen.lock = vif.m_arlock;
        seen.cache = vif.m_arcache;
        seen.prot = vif.m_arprot;
        seen.qos = vif.m_arqos;
        seen.ar_cycle = tb_clock::mesh_cycle;
        claim_id(seen.id);
        stall_count = 0;

        // Take data and responses when the read is accepted
        probe.addr = seen.addr;
        probe.len = seen.len;
        probe.size = seen.size;
        probe.burst = seen.burst;
        area = area_of(seen.addr);
        response = new();
        response.id = seen.id;
        response.resp = new[probe.beats()];
        response.data = new[probe.beats()];
        for (int k = 0; k < probe.beats(); k++) begin
          addr_t base = probe.beat_addr(k) & ~addr_t'(BUS_MASK);
          response.resp[k] = OKAY;
          if ((area == AREA_SLVERR || area == AREA_DECERR) && probe.beat_addr(k)[ERROR_BIT]) begin
            response.resp[k] = area == AREA_SLVERR ? SLVERR : DECERR;
          end
          if (area == AREA_FIFO) begin
            response.data[k] = 64'(fifo_count);
            fifo_count++;
          end else begin
            for (int lane = 0; lane < BUS_BYTES; lane++) response.data[k][lane*8+:8] = read_byte(base + addr_t'(lane));
          end
        end
        response.txn = scoreboard.read_landed(seen);
        schedule(response, area);
      end

      if (b_current != null && vif.m_bvalid && vif.m_bready) begin
        if (b_current.txn != null && b_current.txn.target_b_cycle < 0) b_current.txn.target_b_cycle = tb_clock::mesh_cycle;
        if (b_current.performed != null) store(b_current.performed, b_current.performed_shape);
        if (b_current.old_epoch) id_old[b_current.id] = 0;
        else id_busy[b_current.id] = 0;
        b_current = null;
      end
      if (r_current != null && vif.m_rvalid && vif.m_rready) begin
        r_current.beat++;
        if (r_current.beat == r_current.resp.size()) begin
          if (r_current.old_epoch) id_old[r_current.id] = 0;
          else id_busy[r_current.id] = 0;
          r_current = null;
        end else if (interleave && chance(30)) begin
          pending.push_front(r_current);
          r_current = null;
        end
      end
    endfunction

    // Oldest response first within one ID, any order across IDs
    function slave_response pick(bit write);
      int choices[$];
      bit seen_id[bit [5:0]];
      foreach (pending[i]) begin
        bit [5:0] key = pending[i].id;
        if (pending[i].write != write) continue;
        if (seen_id.exists(key)) continue;
        seen_id[key] = 1;
        if (pending[i].ready_cycle <= cycle) choices.push_back(i);
      end
      if (choices.size() == 0) return null;
      begin
        int index = choices[$urandom_range(0, choices.size() - 1)];
        slave_response chosen = pending[index];
        pending.delete(index);
        return chosen;
      end
    endfunction

    function bit stalled(bit valid, addr_t addr);
      if (!valid || area_of(addr) != AREA_STALL || stall_count >= stall_cycles) return 0;
      stall_count++;
      return 1;
    endfunction

    // Drive the channels after the falling edge
    function void drive();
      if (!vif.rst_n) begin
        vif.m_awready = 0;
        vif.m_wready = 0;
        vif.m_arready = 0;
        vif.m_bvalid = 0;
        vif.m_rvalid = 0;
        return;
      end

      vif.m_awready = !stalled(vif.m_awvalid, vif.m_awaddr) && chance(awready_percent);
      vif.m_wready = chance(wready_percent);
      vif.m_arready = !stalled(vif.m_arvalid, vif.m_araddr) && chance(arready_percent);

      if (b_current == null) b_current = pick(1);
      vif.m_bvalid = b_current != null;
      if (b_current != null) begin
        vif.m_bid = b_current.id;
        vif.m_bresp = b_current.resp[0];
      end

      if (r_current == null) r_current = pick(0);
      vif.m_rvalid = r_current != null;
      if (r_current != null) begin
        vif.m_rid = r_current.id;
        vif.m_rdata = r_current.data[r_current.beat];
        vif.m_rresp = r_current.resp[r_current.beat];
        vif.m_rlast = r_current.beat == r_current.resp.size() - 1;
      end
    endfunction
  endclass

  `include "tb_apb_master.svh"

endpackage
