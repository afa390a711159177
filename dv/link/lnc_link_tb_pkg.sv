// Link testbench classes

package lnc_link_tb_pkg;
  import lnc_pkg::*;

`ifdef LNC_LINK_TB_FLIT_W
  localparam int unsigned TB_FLIT_W = `LNC_LINK_TB_FLIT_W;
`else
  localparam int unsigned TB_FLIT_W = FLIT_W_DEFAULT;
`endif
  localparam int unsigned TB_LINK_W = link_word_w(TB_FLIT_W);
  localparam int unsigned TB_VCS = 1 << VC_W;
  localparam int unsigned CREDITS_PER_VC = 8;
  localparam int unsigned DEPTH_MAX = 16;

  function automatic bit coin();
    return $urandom_range(1) == 1;
  endfunction

  typedef virtual lnc_link_tb_if #(.FLIT_W(TB_FLIT_W)) side_vif_t;

  typedef struct {
    flit_sb_t             sb;
    logic [TB_FLIT_W-1:0] data;
    longint               cycle;
  } flit_rec_t;

  // Shared cycle count
  class link_clock;
    static longint cycle = 0;
  endclass

  // Expected traffic of one direction
  class link_scoreboard;
    string name;
    flit_rec_t flits[$];
    int returns_pending[TB_VCS];
    int shrinks_pending[TB_VCS];
    int grows_pending[TB_VCS];
    int advertised[TB_VCS];
    int occupied[TB_VCS];
    int counter[TB_VCS];
    int depth[TB_VCS];
    bit recall_open[TB_VCS];
    bit recall_transit[TB_VCS];
    bit recall_held[TB_VCS];
    int recall_depth[TB_VCS];
    int yields_flight[TB_VCS];
    longint recalls_sent = 0;
    longint yields_taken = 0;
    longint recalls_behind_changes = 0;
    longint changes_sent = 0;
    int changes_pending_max = 0;
    circ_msg_t circs[$];
    bit check_latency = 0;
    longint flits_sent = 0;
    longint flits_received = 0;
    longint credits_received = 0;
    longint circs_received = 0;
    longint latency_max = 0;
    int errors = 0;

    function new(string name);
      this.name = name;
      flush();
    endfunction

    function void fail(string text);
      errors++;
      $error("%s: %s", name, text);
    endfunction

    function int pending(int vc);
      return returns_pending[vc] + shrinks_pending[vc] + grows_pending[vc] + recall_transit[vc]
          + yields_flight[vc];
    endfunction

    function bit empty();
      if (flits.size() != 0 || circs.size() != 0) return 0;
      for (int v = 0; v < TB_VCS; v++) begin
        if (pending(v) != 0) return 0;
      end
      return 1;
    endfunction

    // Return the credit model to its reset state
    function void flush();
      flits.delete();
      circs.delete();
      for (int v = 0; v < TB_VCS; v++) begin
        returns_pending[v] = 0;
        shrinks_pending[v] = 0;
        grows_pending[v] = 0;
        advertised[v] = CREDITS_PER_VC;
        occupied[v] = 0;
        counter[v] = CREDITS_PER_VC;
        depth[v] = CREDITS_PER_VC;
        recall_open[v] = 0;
        recall_transit[v] = 0;
        recall_held[v] = 0;
        recall_depth[v] = 0;
        yields_flight[v] = 0;
      end
    endfunction

    function int credits_waiting();
      int count = 0;
      for (int v = 0; v < TB_VCS; v++) count += pending(v);
      return count;
    endfunction

    // Check whether the input pool may send this message now
    function bit credit_allowed(credit_msg_t msg);
      case (msg.op)
        CREDIT_RETURN: return occupied[msg.vc] > 0;
        CREDIT_SHRINK:
        return occupied[msg.vc] > 0 && advertised[msg.vc] > (recall_open[msg.vc] ? 2 : 1);
        CREDIT_GROW: return advertised[msg.vc] < DEPTH_MAX;
        CREDIT_RECALL: return !recall_open[msg.vc] && advertised[msg.vc] >= 2;
        default: return 0;
      endcase
    endfunction

    // Apply a message at the input pool
    function void sent_credit(credit_msg_t msg);
      case (msg.op)
        CREDIT_RETURN: begin
          occupied[msg.vc]--;
          returns_pending[msg.vc]++;
        end
        CREDIT_SHRINK: begin
          occupied[msg.vc]--;
          advertised[msg.vc]--;
          shrinks_pending[msg.vc]++;
          changes_sent++;
        end
        CREDIT_GROW: begin
          advertised[msg.vc]++;
          grows_pending[msg.vc]++;
          changes_sent++;
        end
        CREDIT_RECALL: begin
          recall_open[msg.vc] = 1;
          recall_transit[msg.vc] = 1;
          recall_depth[msg.vc] = advertised[msg.vc];
          if (shrinks_pending[msg.vc] + grows_pending[msg.vc] != 0) recalls_behind_changes++;
          recalls_sent++;
        end
        default: ;
      endcase
      if (shrinks_pending[msg.vc] + grows_pending[msg.vc] > changes_pending_max) begin
        changes_pending_max = shrinks_pending[msg.vc] + grows_pending[msg.vc];
      end
    endfunction

    // Spend a credit at the sender, as a flit that lands in the pool
    function void spend_credit(int vc);
      if (counter[vc] > 0) begin
        counter[vc]--;
        occupied[vc]++;
      end
    endfunction

    // Give a recalled credit back from the sender's counter
    function bit answer_recall(output int vc);
      for (int v = 0; v < TB_VCS; v++) begin
        if (recall_held[v] && counter[v] > 0) begin
          counter[v]--;
          depth[v]--;
          recall_held[v] = 0;
          yields_flight[v]++;
          vc = v;
          return 1;
        end
      end
      return 0;
    endfunction

    // Take a YIELD at the input pool
    function void got_yield(int vc);
      if (yields_flight[vc] == 0 || !recall_open[vc]) begin
        fail($sformatf("YIELD for vc %0d without its recall", vc));
        return;
      end
      yields_flight[vc]--;
      advertised[vc]--;
      recall_open[vc] = 0;
      yields_taken++;
    endfunction

    // Check every VC after the link has drained
    function void check_credits();
      for (int v = 0; v < TB_VCS; v++) begin
        if (depth[v] != advertised[v] || counter[v] + occupied[v] != advertised[v]) begin
          fail($sformatf(
               "vc %0d drained with depth %0d counter %0d occupied %0d, advertised %0d",
               v,
               depth[v],
               counter[v],
               occupied[v],
               advertised[v]
               ));
        end
      end
    endfunction

    // Compare deliveries with the oldest expected item
    function void got_flit(flit_sb_t sb, logic [TB_FLIT_W-1:0] data);
      flit_rec_t expected;
      longint latency;
      if (flits.size() == 0) begin
        fail($sformatf("flit delivered with none outstanding (vc %0d)", sb.vc));
        return;
      end
      expected = flits.pop_front();
      if (expected.sb !== sb || expected.data !== data) begin
        fail($sformatf(
             "flit %0d mismatch: got vc %0d kind %0d data %h, expected vc %0d kind %0d data %h",
             flits_received,
             sb.vc,
             sb.kind,
             data[31:0],
             expected.sb.vc,
             expected.sb.kind,
             expected.data[31:0]
             ));
      end
      latency = link_clock::cycle - expected.cycle;
      if (latency > latency_max) latency_max = latency;
      if (check_latency && latency != 1) begin
        fail($sformatf(
             "flit %0d took %0d cycles from transmitter to receiver, expected 1",
             flits_received,
             latency
             ));
      end
      flits_received++;
    endfunction

    // Match a delivered message against those sent
    // A RETURN may stand for a SHRINK and a GROW of its VC that the link merged.
    function void got_credit(credit_msg_t msg);
      int v = int'(msg.vc);
      bit known = 1;
      // A RECALL must find every depth change sent before it applied, and none after it
      if (msg.op == CREDIT_RECALL) begin
        if (!recall_transit[v]) fail($sformatf("RECALL for vc %0d was never sent", v));
        if (depth[v] != recall_depth[v]) begin
          fail($sformatf(
               "RECALL for vc %0d found depth %0d, sent at depth %0d", v, depth[v], recall_depth[v]
               ));
        end
        recall_transit[v] = 0;
        recall_held[v] = 1;
        credits_received++;
        return;
      end
      case (msg.op)
        CREDIT_RETURN: begin
          if (returns_pending[v] > 0) begin
            returns_pending[v]--;
          end else if (shrinks_pending[v] > 0 && grows_pending[v] > 0) begin
            shrinks_pending[v]--;
            grows_pending[v]--;
          end else begin
            known = 0;
          end
          counter[v]++;
        end
        CREDIT_SHRINK: begin
          if (shrinks_pending[v] > 0) shrinks_pending[v]--;
          else known = 0;
          depth[v]--;
        end
        default: begin
          if (grows_pending[v] > 0) grows_pending[v]--;
          else known = 0;
          depth[v]++;
          counter[v]++;
        end
      endcase
      if (!known) begin
        fail($sformatf("credit %s for vc %0d was never sent", msg.op.name(), v));
      end
      if (counter[v] < 0 || counter[v] > depth[v]) begin
        fail($sformatf(
             "vc %0d counter %0d outside 0..%0d after %s", v, counter[v], depth[v], msg.op.name()));
      end
      if (counter[v] + occupied[v] + returns_pending[v] + grows_pending[v] + yields_flight[v]
          != advertised[v]
          || depth[v] + grows_pending[v] - shrinks_pending[v] + yields_flight[v] != advertised[v]) begin
        fail($sformatf(
             "vc %0d after %s: counter %0d depth %0d occupied %0d, %0d/%0d/%0d pending, advertised %0d",
             v,
             msg.op.name(),
             counter[v],
             depth[v],
             occupied[v],
             returns_pending[v],
             shrinks_pending[v],
             grows_pending[v],
             advertised[v]
             ));
      end
      credits_received++;
    endfunction

    function void got_circ(circ_msg_t msg);
      circ_msg_t expected;
      if (circs.size() == 0) begin
        fail($sformatf("circuit message %s with none outstanding", msg.op.name()));
        return;
      end
      expected = circs.pop_front();
      if (expected != msg) begin
        fail($sformatf("circuit message %h delivered, expected %h", msg, expected));
      end
      circs_received++;
    endfunction
  endclass

  // Traffic source of one side
  // Flits are granted only while tx_ready is high and reach the link two
  // cycles after the grant, as from the crossbar output register.
  class link_source;
    side_vif_t vif;
    link_scoreboard scoreboard;
    link_scoreboard far;
    bit enabled = 0;
    int recall_percent = 0;
    bit return_while_blocked = 0;
    int flit_percent = 0;
    int credit_percent = 0;
    int change_percent = 10;
    int spend_percent = 50;
    int credit_vc = -1;
    credit_op_e credit_script[$];
    int circ_percent = 0;
    bit granted[2];
    flit_rec_t granted_flit[2];
    bit circ_holding = 0;
    circ_msg_t circ_held;
    longint ready_low_cycles = 0;

    function new(side_vif_t vif, link_scoreboard scoreboard);
      this.vif = vif;
      this.scoreboard = scoreboard;
      granted[0] = 0;
      granted[1] = 0;
    endfunction

    // Drop grants in flight, as the crossbar output register does in reset
    function void flush();
      granted[0] = 0;
      granted[1] = 0;
    endfunction

    function bit busy();
      return granted[0] || granted[1] || circ_holding;
    endfunction

    function flit_rec_t random_flit();
      flit_rec_t flit;
      flit.sb.kind = flit_kind_e'($urandom_range(3));
      flit.sb.vc = VC_W'($urandom_range(TB_VCS - 1));
      flit.sb.poison = ($urandom_range(15) == 0);
      for (int i = 0; i < TB_FLIT_W; i += 32) begin
        flit.data[i+:32] = $urandom();
      end
      return flit;
    endfunction

    function void idle();
      vif.tx_flit_valid = 1'b0;
      vif.tx_flit_sb = '0;
      vif.tx_flit_data = '0;
      vif.tx_credit_msg = '0;
      vif.tx_answer_msg = '0;
      vif.tx_circ_msg = '0;
      vif.force_dead = 1'b0;
    endfunction

    // Drive one cycle, called at the falling edge
    function void step();
      flit_rec_t   flit;
      credit_msg_t credit;

      // Flit granted two cycles ago
      if (granted[1]) begin
        flit = granted_flit[1];
        flit.cycle = link_clock::cycle;
        vif.tx_flit_valid = 1'b1;
        vif.tx_flit_sb = flit.sb;
        vif.tx_flit_data = flit.data;
        scoreboard.flits.push_back(flit);
        scoreboard.flits_sent++;
      end else begin
        vif.tx_flit_valid = 1'b0;
        vif.tx_flit_sb = '0;
        vif.tx_flit_data = '0;
      end
      granted[1] = granted[0];
      granted_flit[1] = granted_flit[0];
      granted[0] = 0;
      if (enabled && !vif.tx_ready) ready_low_cycles++;
      if (enabled && vif.tx_ready && ($urandom_range(99) < flit_percent)) begin
        granted[0] = 1;
        granted_flit[0] = random_flit();
      end

      // Spend credits at the far side
      for (int v = 0; v < TB_VCS; v++) begin
        if (enabled && ($urandom_range(99) < spend_percent)) scoreboard.spend_credit(v);
      end

      // Send a scripted or random message the pool allows
      credit = '0;
      if (enabled && credit_script.size() != 0) begin
        credit.vc = VC_W'(credit_vc);
        credit.op = credit_script[0];
        if (scoreboard.credit_allowed(credit)) begin
          void'(credit_script.pop_front());
        end else begin
          // A waiting RECALL, or any waiting message in the recall test, lets returns go on
          credit.op = (credit.op == CREDIT_RECALL || return_while_blocked) ? CREDIT_RETURN
              : CREDIT_NONE;
          if (!scoreboard.credit_allowed(credit)) credit.op = CREDIT_NONE;
        end
      end else if (enabled && ($urandom_range(99) < credit_percent)) begin
        credit.vc = VC_W'((credit_vc < 0) ? $urandom_range(TB_VCS - 1) : credit_vc);
        if ($urandom_range(99) < recall_percent) begin
          credit.op = CREDIT_RECALL;
        end else if ($urandom_range(99) < change_percent) begin
          credit.op = coin() ? CREDIT_SHRINK : CREDIT_GROW;
        end else begin
          credit.op = CREDIT_RETURN;
        end
        if (!scoreboard.credit_allowed(credit)) credit.op = CREDIT_NONE;
      end
      scoreboard.sent_credit(credit);
      vif.tx_credit_msg = (credit.op == CREDIT_NONE) ? '0 : credit;

      // Answer a recall of the far pool from a credit left after this cycle's spending
      begin
        int answer_vc;
        vif.tx_answer_msg = '0;
        if (far != null && far.answer_recall(answer_vc)) begin
          vif.tx_answer_msg = '{op: CREDIT_YIELD, vc: VC_W'(answer_vc)};
        end
      end

      // Circuit message held until taken
      if (!circ_holding && enabled && ($urandom_range(99) < circ_percent)) begin
        circ_held.op = circ_op_e'($urandom_range(6, 1));
        circ_held.vc = VC_W'($urandom_range(TB_VCS - 1));
        circ_held.cause = cause_t'($urandom_range(15));
        circ_held.cut = coin();
        circ_held.info = CIRC_INFO_W'($urandom());
        circ_holding = 1;
      end
      vif.tx_circ_msg = circ_holding ? circ_held : '0;
      if (circ_holding && vif.tx_circ_ready) begin
        scoreboard.circs.push_back(circ_held);
        circ_holding = 0;
      end
    endfunction
  endclass

  // Receiver monitor of one side
  class link_monitor;
    side_vif_t vif;
    link_scoreboard scoreboard;
    link_scoreboard own;
    string name;
    longint dead_cycle = -1;
    longint crc_errors = 0;
    longint replays = 0;
    longint replay_cycles[$];

    function new(string name, side_vif_t vif, link_scoreboard scoreboard);
      this.name = name;
      this.vif = vif;
      this.scoreboard = scoreboard;
    endfunction

    // Sample one cycle, called at the falling edge
    function void step();
      if (vif.rx_flit_valid) scoreboard.got_flit(vif.rx_flit_sb, vif.rx_flit_data);
      if (vif.rx_credit_msg.op == CREDIT_YIELD) own.got_yield(int'(vif.rx_credit_msg.vc));
      else if (vif.rx_credit_msg.op != CREDIT_NONE) scoreboard.got_credit(vif.rx_credit_msg);
      if (vif.rx_circ_msg.op != CIRC_NONE) scoreboard.got_circ(vif.rx_circ_msg);
      if (vif.crc_error) crc_errors++;
      if (vif.replay) begin
        replays++;
        replay_cycles.push_back(link_clock::cycle);
      end
      if (vif.dead && dead_cycle < 0) begin
        dead_cycle = link_clock::cycle;
        $display("[%0d] side %s reports its link dead", link_clock::cycle, name);
      end
    endfunction
  endclass

  // Faulty wire leaving one side
  class link_channel;
    side_vif_t vif;
    string name;
    int flip_permille = 0;
    int drop_permille = 0;
    int drop_heartbeat_permille = 0;
    bit cut = 0;
    int flip_next = 0;
    longint words = 0;
    longint flipped = 0;
    longint dropped = 0;
    longint replay_requests = 0;

    function new(string name, side_vif_t vif);
      this.name = name;
      this.vif  = vif;
    endfunction

    function void clear();
      flip_permille = 0;
      drop_permille = 0;
      drop_heartbeat_permille = 0;
      cut = 0;
      flip_next = 0;
    endfunction

    // Decide the fault of this cycle's word, called after the transmitter settles
    function void step();
      link_ctl_t ctl;
      logic [TB_LINK_W-1:0] mask;
      bit drop;
      int bits;
      mask = '0;
      drop = 0;
      ctl  = link_ctl_t'(vif.wire_word[TB_LINK_W-1-:LINK_CTL_W]);
      if (vif.wire_valid && !cut) begin
        words++;
        if (ctl.replay_req) replay_requests++;
        if ($urandom_range(999) < drop_permille) drop = 1;
        if (ctl.heartbeat && ($urandom_range(999) < drop_heartbeat_permille)) drop = 1;
        if (!drop && (flip_next > 0 || $urandom_range(999) < flip_permille)) begin
          if (flip_next > 0) flip_next--;
          bits = $urandom_range(3, 1);
          for (int i = 0; i < bits; i++) mask[$urandom_range(TB_LINK_W-1)] = 1'b1;
          flipped++;
        end
        if (drop) dropped++;
      end
      vif.flip_mask = mask;
      vif.drop = drop;
      vif.cut = cut;
    endfunction
  endclass

  // Two links back to back
  class link_env;
    side_vif_t side_a;
    side_vif_t side_b;
    link_scoreboard to_b;
    link_scoreboard to_a;
    link_source source_a;
    link_source source_b;
    link_monitor monitor_a;
    link_monitor monitor_b;
    link_channel wire_ab;
    link_channel wire_ba;
    mesh_cfg_t cfg;
    string test_name;

    function new(side_vif_t side_a, side_vif_t side_b);
      this.side_a = side_a;
      this.side_b = side_b;
      to_b = new("a->b");
      to_a = new("b->a");
      source_a = new(side_a, to_b);
      source_b = new(side_b, to_a);
      monitor_a = new("a", side_a, to_a);
      monitor_b = new("b", side_b, to_b);
      source_a.far = to_a;
      source_b.far = to_b;
      monitor_a.own = to_b;
      monitor_b.own = to_a;
      wire_ab = new("a->b", side_a);
      wire_ba = new("b->a", side_b);
      cfg = MESH_CFG_RESET;
    endfunction

    function int errors();
      return to_a.errors + to_b.errors;
    endfunction

    // Run every cycle in a fixed order
    // Sources drive at the falling edge, monitors sample the receivers, and the
    // channels judge each word once the transmitters have settled.
    task automatic cycle_loop();
      forever begin
        @(negedge side_a.clk);
        monitor_a.step();
        monitor_b.step();
        source_a.step();
        source_b.step();
        #1;
        wire_ab.step();
        wire_ba.step();
      end
    endtask

    task automatic count_cycles();
      forever begin
        @(posedge side_a.clk);
        link_clock::cycle++;
        if (link_clock::cycle % 5000 == 0) report("progress");
      end
    endtask

    function void report(string label);
      $display("[%0d] %s: a->b %0d/%0d flits, b->a %0d/%0d flits, credits %0d/%0d, circuit %0d/%0d",
               link_clock::cycle, label, to_b.flits_received, to_b.flits_sent, to_a.flits_received,
               to_a.flits_sent, to_b.credits_received, to_a.credits_received, to_b.circs_received,
               to_a.circs_received);
      $display(
          "[%0d] %s: replays a %0d b %0d, crc errors a %0d b %0d, flipped %0d/%0d, dropped %0d/%0d",
          link_clock::cycle, label, monitor_a.replays, monitor_b.replays, monitor_a.crc_errors,
          monitor_b.crc_errors, wire_ab.flipped, wire_ba.flipped, wire_ab.dropped, wire_ba.dropped);
    endfunction

    task automatic wait_cycles(int count);
      repeat (count) @(negedge side_a.clk);
    endtask

    task automatic reset();
      side_a.cfg   = cfg;
      side_b.cfg   = cfg;
      side_a.rst_n = 1'b0;
      side_b.rst_n = 1'b0;
      source_a.idle();
      source_b.idle();
      side_a.flip_mask = '0;
      side_b.flip_mask = '0;
      side_a.drop = 1'b0;
      side_b.drop = 1'b0;
      side_a.cut = 1'b0;
      side_b.cut = 1'b0;
      wait_cycles(4);
      side_a.rst_n = 1'b1;
      side_b.rst_n = 1'b1;
      $display("[%0d] reset released", link_clock::cycle);
    endtask

    function void set_traffic(link_source source, int flit_percent, int credit_percent,
                              int circ_percent);
      source.flit_percent = flit_percent;
      source.credit_percent = credit_percent;
      source.circ_percent = circ_percent;
      source.enabled = 1;
    endfunction

    function bit settled();
      return to_a.empty() && to_b.empty() && !source_a.busy() && !source_b.busy();
    endfunction

    // Stop the sources and wait for every expected item
    task automatic drain(int limit);
      int waited = 0;
      source_a.enabled = 0;
      source_b.enabled = 0;
      wire_ab.clear();
      wire_ba.clear();
      while (waited < limit && !settled()) begin
        wait_cycles(1);
        waited++;
      end
      if (!(to_a.empty() && to_b.empty())) begin
        to_b.fail($sformatf(
                  "not drained after %0d cycles: %0d flits, %0d credits, %0d circuit messages left",
                  limit,
                  to_b.flits.size(),
                  to_b.credits_waiting(),
                  to_b.circs.size()
                  ));
        to_a.fail($sformatf(
                  "not drained after %0d cycles: %0d flits, %0d credits, %0d circuit messages left",
                  limit,
                  to_a.flits.size(),
                  to_a.credits_waiting(),
                  to_a.circs.size()
                  ));
      end else begin
        $display("[%0d] drained in %0d cycles", link_clock::cycle, waited);
        to_b.check_credits();
        to_a.check_credits();
      end
    endtask

    function void expect_alive();
      if (side_a.dead || side_b.dead) begin
        to_b.fail(
            $sformatf(
            "link died (a %0b, b %0b) in a test that must keep it alive", side_a.dead, side_b.dead
            ));
      end
    endfunction

    function void expect_true(bit condition, string text);
      if (!condition) to_b.fail(text);
    endfunction

    // Error-free, full rate both ways
    task automatic test_throughput();
      localparam int WARMUP = 200;
      localparam int WINDOW = 4000;
      longint start_b;
      longint start_a;
      longint delivered_b;
      longint delivered_a;
      reset();
      to_a.check_latency = 1;
      to_b.check_latency = 1;
      set_traffic(source_a, 100, 60, 30);
      set_traffic(source_b, 100, 60, 30);
      wait_cycles(WARMUP);
      start_b = to_b.flits_received;
      start_a = to_a.flits_received;
      source_a.ready_low_cycles = 0;
      source_b.ready_low_cycles = 0;
      wait_cycles(WINDOW);
      delivered_b = to_b.flits_received - start_b;
      delivered_a = to_a.flits_received - start_a;
      $display("[%0d] throughput a->b %0d flits in %0d cycles, b->a %0d flits in %0d cycles",
               link_clock::cycle, delivered_b, WINDOW, delivered_a, WINDOW);
      expect_true(delivered_b == WINDOW, "a->b did not sustain one flit per cycle");
      expect_true(delivered_a == WINDOW, "b->a did not sustain one flit per cycle");
      expect_true(source_a.ready_low_cycles == 0 && source_b.ready_low_cycles == 0, $sformatf(
                  "tx_ready dropped without errors (a %0d, b %0d cycles)",
                  source_a.ready_low_cycles,
                  source_b.ready_low_cycles
                  ));
      drain(200);
      expect_true(monitor_a.replays == 0 && monitor_b.replays == 0, "replay without errors");
      expect_true(monitor_a.crc_errors == 0 && monitor_b.crc_errors == 0,
                  "CRC error without errors");
      expect_alive();
    endtask

    // Random traffic and faults in phases
    task automatic test_random();
      localparam int PHASES = 10;
      localparam int PHASE_CYCLES = 2000;
      int rates [5] = '{0, 20, 50, 80, 100};
      int faults[4] = '{0, 2, 10, 20};
      cfg.error_threshold = 8'd255;
      cfg.error_window = 16'd1024;
      reset();
      for (int phase = 0; phase < PHASES; phase++) begin
        set_traffic(source_a, rates[$urandom_range(4)], $urandom_range(100), $urandom_range(60));
        set_traffic(source_b, rates[$urandom_range(4)], $urandom_range(100), $urandom_range(60));
        wire_ab.flip_permille = faults[$urandom_range(3)];
        wire_ab.drop_permille = faults[$urandom_range(3)];
        wire_ba.flip_permille = faults[$urandom_range(3)];
        wire_ba.drop_permille = faults[$urandom_range(3)];
        wire_ab.drop_heartbeat_permille = coin() ? 0 : 100;
        wire_ba.drop_heartbeat_permille = coin() ? 0 : 100;
        $display("[%0d] phase %0d: flits %0d%%/%0d%%, flips %0d/%0d, drops %0d/%0d per mille",
                 link_clock::cycle, phase, source_a.flit_percent, source_b.flit_percent,
                 wire_ab.flip_permille, wire_ba.flip_permille, wire_ab.drop_permille,
                 wire_ba.drop_permille);
        wait_cycles(PHASE_CYCLES);
      end
      drain(2000);
      expect_true(monitor_a.replays > 0 && monitor_b.replays > 0, "random faults caused no replay");
      expect_alive();

      // Keep an idle link alive on heartbeats alone
      wait_cycles(8 * cfg.heartbeat_timeout);
      $display("[%0d] idle for %0d cycles", link_clock::cycle, 8 * cfg.heartbeat_timeout);
      expect_alive();
    endtask

    // Acknowledgments lost in both directions
    task automatic test_ack_loss();
      localparam int BURSTS = 60;
      cfg.error_threshold = 8'd255;
      reset();
      wire_ab.drop_heartbeat_permille = 500;
      wire_ba.drop_heartbeat_permille = 500;
      for (int burst = 0; burst < BURSTS; burst++) begin
        set_traffic(source_a, 100, 30, 10);
        set_traffic(source_b, 100, 30, 10);
        wait_cycles($urandom_range(30, 5));
        source_a.flit_percent = 0;
        source_b.flit_percent = 0;
        wait_cycles($urandom_range(60, 20));
        if (burst % 4 == 1) begin
          wire_ab.cut = 1;
          wait_cycles($urandom_range(20, 8));
          wire_ab.cut = 0;
        end else if (burst % 4 == 3) begin
          wire_ba.cut = 1;
          wait_cycles($urandom_range(20, 8));
          wire_ba.cut = 0;
        end
      end
      drain(1000);
      expect_true(monitor_a.replays > 0 && monitor_b.replays > 0,
                  "lost acknowledgments caused no replay");
      expect_alive();
    endtask

    // Replays from the timeout alone
    task automatic test_replay_timeout();
      localparam int OUTAGES = 12;
      cfg.replay_timeout  = 8'd12;
      cfg.error_threshold = 8'd255;
      reset();
      set_traffic(source_a, 100, 40, 20);
      for (int outage = 0; outage < OUTAGES; outage++) begin
        longint start;
        longint first;
        wait_cycles($urandom_range(150, 50));
        monitor_a.replay_cycles.delete();
        wire_ba.cut = 1;
        start = link_clock::cycle;
        wait_cycles(30);
        wire_ba.cut = 0;
        first = (monitor_a.replay_cycles.size() != 0) ? monitor_a.replay_cycles[0] - start : -1;
        $display("[%0d] outage %0d: first replay %0d cycles after the acknowledgments stopped",
                 link_clock::cycle, outage, first);
        expect_true(
            first >= longint'(cfg.replay_timeout) && first <= longint'(cfg.replay_timeout) + 6,
            $sformatf(
            "timeout replay %0d cycles after the outage began, expected %0d to %0d",
            first,
            cfg.replay_timeout,
            cfg.replay_timeout + 6
            ));
      end
      drain(500);
      expect_true(monitor_a.replays >= OUTAGES, $sformatf(
                  "only %0d timeout replays for %0d outages", monitor_a.replays, OUTAGES));
      expect_true(wire_ba.replay_requests == 0, "receiver asked for a replay on a clean line");
      expect_true(monitor_b.crc_errors == 0, "CRC error on a clean line");
      expect_alive();
    endtask

    // CRC errors in one direction, recovered by replay requests
    task automatic test_crc_replay();
      localparam int CYCLES = 6000;
      longint start;
      longint delivered;
      cfg.replay_timeout  = 8'd100;
      cfg.error_threshold = 8'd255;
      reset();
      set_traffic(source_a, 100, 40, 20);
      set_traffic(source_b, 30, 20, 10);
      wire_ab.flip_permille = 10;
      wait_cycles(100);
      start = to_b.flits_received;
      wait_cycles(CYCLES);
      delivered = to_b.flits_received - start;
      $display(
          "[%0d] a->b %0d flits in %0d cycles with %0d corrupted words and %0d replay requests",
          link_clock::cycle, delivered, CYCLES, wire_ab.flipped, wire_ba.replay_requests);
      drain(500);
      expect_true(wire_ba.replay_requests > 0, "no replay request for CRC errors");
      expect_true(
          monitor_b.crc_errors == wire_ab.flipped, $sformatf(
          "%0d CRC errors reported for %0d corrupted words", monitor_b.crc_errors, wire_ab.flipped
          ));
      expect_true(delivered * 10 >= CYCLES * 8,
                  "replay requests did not keep 80% of the flit rate");
      expect_alive();
    endtask

    // Reset both sides in mid-traffic
    // Everything in flight is lost. Nothing may be accepted or sent while reset
    // is asserted, and traffic offered in the first cycle after it must arrive.
    task automatic test_mid_reset();
      localparam int RESETS = 5;
      cfg.error_threshold = 8'd255;
      reset();
      for (int round = 0; round < RESETS; round++) begin
        set_traffic(source_a, 80, 50, 40);
        set_traffic(source_b, 80, 50, 40);
        wire_ab.flip_permille = 5;
        wire_ba.drop_permille = 5;
        wait_cycles($urandom_range(800, 200));
        side_a.rst_n = 1'b0;
        side_b.rst_n = 1'b0;
        source_a.flush();
        source_b.flush();
        $display("[%0d] reset %0d asserted with %0d and %0d flits in flight", link_clock::cycle,
                 round, to_b.flits.size(), to_a.flits.size());
        for (int held = 0; held < 4; held++) begin
          wait_cycles(1);
          to_b.flush();
          to_a.flush();
          expect_true(!side_a.tx_ready && !side_b.tx_ready, "tx_ready high in reset");
          expect_true(!side_a.tx_circ_ready && !side_b.tx_circ_ready,
                      "tx_circ.ready high in reset");
          expect_true(!side_a.wire_valid && !side_b.wire_valid, "word sent in reset");
        end
        side_a.rst_n = 1'b1;
        side_b.rst_n = 1'b1;
        wait_cycles(300);
      end
      drain(1000);
      expect_alive();
    endtask

    // Check that both sides die within the bound
    function void check_symmetric_death(longint start, longint first_bound);
      longint first;
      longint second;
      expect_true(
          monitor_a.dead_cycle >= 0 && monitor_b.dead_cycle >= 0, $sformatf(
          "death not symmetric: a at %0d, b at %0d", monitor_a.dead_cycle, monitor_b.dead_cycle));
      if (monitor_a.dead_cycle < 0 || monitor_b.dead_cycle < 0) return;
      first  = monitor_a.dead_cycle;
      second = monitor_b.dead_cycle;
      if (second < first) begin
        first  = monitor_b.dead_cycle;
        second = monitor_a.dead_cycle;
      end
      $display("[%0d] first side dead %0d cycles after the fault, second %0d cycles later",
               link_clock::cycle, first - start, second - first);
      expect_true(first >= start, "link died before the fault");
      expect_true(first - start <= first_bound, $sformatf(
                  "first death %0d cycles after the fault, bound %0d", first - start, first_bound));
      expect_true(second - first <= longint'(cfg.heartbeat_timeout) + 4, $sformatf(
                  "second death %0d cycles after the first, bound %0d",
                  second - first,
                  cfg.heartbeat_timeout + 4
                  ));
    endfunction

    // Wire cut in one direction
    task automatic test_heartbeat_death();
      longint start;
      cfg.heartbeat_timeout = 8'd40;
      reset();
      set_traffic(source_a, 60, 40, 20);
      set_traffic(source_b, 60, 40, 20);
      wait_cycles($urandom_range(1500, 500));
      expect_alive();
      start = link_clock::cycle;
      if (coin()) wire_ab.cut = 1;
      else wire_ba.cut = 1;
      $display("[%0d] wire %s cut", link_clock::cycle, wire_ab.cut ? "a->b" : "b->a");
      wait_cycles(4 * cfg.heartbeat_timeout);
      check_symmetric_death(start, longint'(cfg.heartbeat_timeout) + 4);
      wait_cycles(200);
    endtask

    // Write one HEARTBEAT_TIMEOUT to both sides in the same cycle
    task automatic set_heartbeat_timeout(logic [7:0] timeout);
      cfg.heartbeat_timeout = timeout;
      side_a.cfg = cfg;
      side_b.cfg = cfg;
    endtask

    // Lower HEARTBEAT_TIMEOUT on both sides of an idle link
    task automatic test_heartbeat_lower();
      localparam int SWEEP = 16;
      localparam int ROUNDS = SWEEP + 40;
      logic [7:0] high;
      logic [7:0] low;
      int wait_before;
      longint written;
      cfg.replay_timeout = 8'd15;
      cfg.heartbeat_timeout = 8'd64;
      reset();

      for (int round = 0; round < ROUNDS && errors() == 0; round++) begin
        // Sweep 64 to 15 over one heartbeat spacing, then take random pairs
        if (round < SWEEP) begin
          high = 8'd64;
          low = 8'd15;
          wait_before = 64 + round;
          cfg.replay_timeout = 8'd15;
        end else begin
          high = 8'($urandom_range(255, 32));
          low = 8'($urandom_range(int'(high) - 1, 8));
          wait_before = $urandom_range(2 * int'(high), int'(high));
          cfg.replay_timeout = 8'd8;
        end
        set_heartbeat_timeout(high);

        // Lower the timeout on both sides at once
        wait_cycles(wait_before);
        expect_alive();
        set_heartbeat_timeout(low);
        written = link_clock::cycle;
        wait_cycles(4 * int'(low) + 40);
        $display("[%0d] round %0d: HEARTBEAT_TIMEOUT %0d to %0d at cycle %0d, %s", link_clock::cycle,
                 round, high, low, written, side_a.dead || side_b.dead ? "link dead" : "link alive");
        expect_alive();
      end

      // Check that a silent line still dies on the lowered count
      if (errors() == 0) begin
        set_heartbeat_timeout(8'd64);
        wait_cycles($urandom_range(128, 64));
        wire_ab.cut = 1;
        $display("[%0d] wire a->b cut", link_clock::cycle);
        wait_cycles(20);
        set_heartbeat_timeout(8'd16);
        written = link_clock::cycle;
        $display("[%0d] HEARTBEAT_TIMEOUT 64 to 16 after 20 silent cycles", link_clock::cycle);
        wait_cycles(4 * int'(cfg.heartbeat_timeout));
        check_symmetric_death(written, longint'(cfg.heartbeat_timeout) + 4);
        expect_true(monitor_b.dead_cycle < 0 || monitor_b.dead_cycle - written
                    >= longint'(cfg.heartbeat_timeout) - 2, $sformatf(
                    "side b died %0d cycles after the timeout was lowered to %0d",
                    monitor_b.dead_cycle - written,
                    cfg.heartbeat_timeout
                    ));
      end
    endtask

    // CRC errors above the threshold
    task automatic test_error_death();
      longint start;
      cfg.error_threshold = 8'd12;
      cfg.error_window = 16'd256;
      reset();
      set_traffic(source_a, 100, 40, 20);
      set_traffic(source_b, 100, 40, 20);
      wait_cycles($urandom_range(1500, 500));
      expect_alive();
      start = link_clock::cycle;
      if (coin()) wire_ab.flip_permille = 100;
      else wire_ba.flip_permille = 100;
      $display("[%0d] errors on wire %s", link_clock::cycle,
               wire_ab.flip_permille != 0 ? "a->b" : "b->a");
      wait_cycles(4 * cfg.error_window);
      check_symmetric_death(start, 2 * longint'(cfg.error_window) + 4);
      wait_cycles(200);
    endtask

    // Corrupt one word from a to b in each of the next cycles that carry one
    task automatic corrupt_words(input int count, input int spacing, output longint last);
      for (int i = 0; i < count; i++) begin
        wire_ab.flip_next = 1;
        while (wire_ab.flip_next != 0 && !side_a.dead) wait_cycles(1);
        last = link_clock::cycle;
        wait_cycles(spacing);
      end
    endtask

    // Errors split across an edge of ERROR_WINDOW
    // Exactly ERROR_THRESHOLD errors must leave the link alive. One more, split
    // so that neither consecutive window holds more than the threshold, must
    // kill it, because the window slides.
    task automatic test_error_window();
      localparam int THRESHOLD = 12;
      localparam int WINDOW = 512;
      localparam int SPACING = 6;
      longint released;
      longint edge_cycle;
      longint last;
      cfg.error_threshold = 8'(THRESHOLD);
      cfg.error_window = 16'(WINDOW);
      cfg.replay_timeout = 8'd100;
      reset();
      released = link_clock::cycle;
      set_traffic(source_a, 100, 20, 10);
      set_traffic(source_b, 30, 20, 10);

      // Stay alive at the threshold
      wait_cycles(100);
      corrupt_words(THRESHOLD, SPACING, last);
      wait_cycles(200);
      $display("[%0d] %0d errors seen by b, %0d replays by a", link_clock::cycle,
               monitor_b.crc_errors, monitor_a.replays);
      expect_true(monitor_b.crc_errors == THRESHOLD, $sformatf(
                  "%0d CRC errors for %0d corrupted words", monitor_b.crc_errors, THRESHOLD));
      expect_alive();

      // Let those errors leave every window, then straddle an edge
      edge_cycle = released + 4 * WINDOW;
      while (link_clock::cycle < edge_cycle - (THRESHOLD / 2 + 1) * (SPACING + 2)) wait_cycles(1);
      $display("[%0d] burst of %0d errors around the window edge at %0d", link_clock::cycle,
               THRESHOLD + 1, edge_cycle);
      corrupt_words(THRESHOLD + 1, SPACING, last);
      wait_cycles(20);
      $display("[%0d] burst ended at %0d, b saw %0d CRC errors in all", link_clock::cycle, last,
               monitor_b.crc_errors);
      expect_true(monitor_b.dead_cycle >= 0 || monitor_a.dead_cycle >= 0,
                  "burst split across a window edge did not kill the link");
      if (monitor_b.dead_cycle >= 0) begin
        expect_true(
            monitor_b.dead_cycle >= last && monitor_b.dead_cycle <= last + 3, $sformatf(
            "b died %0d cycles after the last error, expected 0 to 3", monitor_b.dead_cycle - last
            ));
      end
      wait_cycles(4 * cfg.heartbeat_timeout);
      expect_true(monitor_a.dead_cycle >= 0 && monitor_b.dead_cycle >= 0,
                  "death not symmetric after the error burst");
    endtask

    // Load a source with depth change patterns on one VC
    function void script_changes(link_source source, int vc, int repeats);
      string patterns[10] = '{
          "SRSRS",
          "GRGRG",
          "SSSS",
          "GGGG",
          "SGSG",
          "GSGS",
          "SRGRSRG",
          "SSSGGG",
          "GGGSSS",
          "SRSRSRSRGRGRGRGR"
      };
      source.credit_vc = vc;
      for (int r = 0; r < repeats; r++) begin
        foreach (patterns[p]) begin
          for (int i = 0; i < patterns[p].len(); i++) begin
            case (patterns[p][i])
              "S": source.credit_script.push_back(CREDIT_SHRINK);
              "G": source.credit_script.push_back(CREDIT_GROW);
              default: source.credit_script.push_back(CREDIT_RETURN);
            endcase
          end
        end
      end
    endfunction

    // Wait until both sources have sent their scripts
    task automatic finish_scripts(int limit);
      int waited = 0;
      while (waited < limit
             && (source_a.credit_script.size() != 0 || source_b.credit_script.size() != 0)) begin
        wait_cycles(1);
        waited++;
      end
      expect_true(source_a.credit_script.size() == 0 && source_b.credit_script.size() == 0,
                  $sformatf("scripts not sent after %0d cycles", limit));
    endtask

    // Runs of depth changes on one VC at one message per cycle
    task automatic test_credit_changes();
      localparam int REPEATS = 20;
      localparam int RANDOM_CYCLES = 4000;
      int vc_a = $urandom_range(TB_VCS - 1);
      int vc_b = $urandom_range(TB_VCS - 1);
      cfg.error_threshold = 8'd255;
      cfg.error_window = 16'd1024;
      reset();
      set_traffic(source_a, 100, 100, 20);
      set_traffic(source_b, 100, 100, 20);
      source_a.spend_percent = 100;
      source_b.spend_percent = 100;

      // Send the patterns on a clean line
      $display("[%0d] patterns on vc %0d (a->b) and vc %0d (b->a), clean line", link_clock::cycle,
               vc_a, vc_b);
      script_changes(source_a, vc_a, REPEATS);
      script_changes(source_b, vc_b, REPEATS);
      finish_scripts(20000);
      report("clean patterns");

      // Send them again while replays hold the messages back
      $display("[%0d] patterns with flips and drops", link_clock::cycle);
      wire_ab.flip_permille = 20;
      wire_ab.drop_permille = 20;
      wire_ba.flip_permille = 20;
      wire_ba.drop_permille = 20;
      script_changes(source_a, vc_a, REPEATS);
      script_changes(source_b, vc_b, REPEATS);
      finish_scripts(40000);
      report("faulty patterns");

      // Send random messages on the same VCs
      $display("[%0d] random changes for %0d cycles", link_clock::cycle, RANDOM_CYCLES);
      source_a.change_percent = 50;
      source_b.change_percent = 50;
      source_a.spend_percent  = 60;
      source_b.spend_percent  = 60;
      wait_cycles(RANDOM_CYCLES);
      drain(2000);
      $display("[%0d] depth changes sent %0d/%0d, at most %0d/%0d of one VC pending",
               link_clock::cycle, to_b.changes_sent, to_a.changes_sent, to_b.changes_pending_max,
               to_a.changes_pending_max);
      expect_true(to_b.changes_pending_max >= 3 && to_a.changes_pending_max >= 3,
                  "never three depth changes of one VC pending");
      expect_true(monitor_a.replays > 0 && monitor_b.replays > 0, "faults caused no replay");
      expect_alive();
    endtask

    // Recalls between depth changes and returns of their own VC
    task automatic test_credit_recall();
      localparam int REPEATS = 20;
      localparam int RANDOM_CYCLES = 6000;
      // Each pattern leaves the depth where it was, a RECALL counting as a SHRINK
      string patterns[8] = '{
          "SCGG",
          "GGCS",
          "CRRGSG",
          "SSCGGG",
          "GGGCSS",
          "CSGSGG",
          "RCRGCRG",
          "SGCGSG"
      };
      int vc_a = $urandom_range(TB_VCS - 1);
      int vc_b = $urandom_range(TB_VCS - 1);
      cfg.error_threshold = 8'd255;
      cfg.error_window = 16'd1024;
      reset();
      set_traffic(source_a, 100, 100, 20);
      set_traffic(source_b, 100, 100, 20);
      source_a.spend_percent = 50;
      source_b.spend_percent = 50;
      source_a.return_while_blocked = 1;
      source_b.return_while_blocked = 1;
      for (int pass = 0; pass < 2; pass++) begin
        $display("[%0d] recall patterns on vc %0d (a->b) and vc %0d (b->a), %s line",
                 link_clock::cycle, vc_a, vc_b, pass == 0 ? "clean" : "faulty");
        if (pass == 1) begin
          wire_ab.flip_permille = 20;
          wire_ab.drop_permille = 20;
          wire_ba.flip_permille = 20;
          wire_ba.drop_permille = 20;
        end
        source_a.credit_vc = vc_a;
        source_b.credit_vc = vc_b;
        for (int r = 0; r < REPEATS; r++) begin
          foreach (patterns[p]) begin
            for (int i = 0; i < patterns[p].len(); i++) begin
              case (patterns[p][i])
                "S": begin
                  source_a.credit_script.push_back(CREDIT_SHRINK);
                  source_b.credit_script.push_back(CREDIT_SHRINK);
                end
                "G": begin
                  source_a.credit_script.push_back(CREDIT_GROW);
                  source_b.credit_script.push_back(CREDIT_GROW);
                end
                "C": begin
                  source_a.credit_script.push_back(CREDIT_RECALL);
                  source_b.credit_script.push_back(CREDIT_RECALL);
                end
                default: begin
                  source_a.credit_script.push_back(CREDIT_RETURN);
                  source_b.credit_script.push_back(CREDIT_RETURN);
                end
              endcase
            end
          end
        end
        finish_scripts(40000);
        report(pass == 0 ? "clean recall patterns" : "faulty recall patterns");
      end

      $display("[%0d] random recalls and changes for %0d cycles", link_clock::cycle, RANDOM_CYCLES);
      source_a.credit_vc = -1;
      source_b.credit_vc = -1;
      source_a.recall_percent = 10;
      source_b.recall_percent = 10;
      source_a.change_percent = 40;
      source_b.change_percent = 40;
      wait_cycles(RANDOM_CYCLES);
      drain(4000);
      $display("[%0d] recalls %0d/%0d sent, %0d/%0d answered, %0d/%0d behind a pending change",
               link_clock::cycle, to_b.recalls_sent, to_a.recalls_sent, to_b.yields_taken,
               to_a.yields_taken, to_b.recalls_behind_changes, to_a.recalls_behind_changes);
      expect_true(to_b.yields_taken > 0 && to_a.yields_taken > 0, "no recall was answered");
      expect_true(to_b.recalls_behind_changes > 0 && to_a.recalls_behind_changes > 0,
                  "no recall queued behind a depth change");
      expect_true(monitor_a.replays > 0 && monitor_b.replays > 0, "faults caused no replay");
      expect_alive();
    endtask

    // Death on request
    task automatic test_force_dead();
      longint start;
      link_source target;
      reset();
      set_traffic(source_a, 80, 40, 20);
      set_traffic(source_b, 80, 40, 20);
      wait_cycles($urandom_range(1500, 500));
      expect_alive();
      target = coin() ? source_a : source_b;
      start = link_clock::cycle;
      target.vif.force_dead = 1'b1;
      wait_cycles(1);
      target.vif.force_dead = 1'b0;
      wait_cycles(4 * cfg.heartbeat_timeout);
      check_symmetric_death(start, 2);
      wait_cycles(200);
    endtask

    task automatic run(string name);
      test_name = name;
      fork
        cycle_loop();
        count_cycles();
      join_none
      case (name)
        "throughput": test_throughput();
        "random": test_random();
        "ack_loss": test_ack_loss();
        "replay_timeout": test_replay_timeout();
        "crc_replay": test_crc_replay();
        "mid_reset": test_mid_reset();
        "heartbeat_death": test_heartbeat_death();
        "heartbeat_lower": test_heartbeat_lower();
        "error_death": test_error_death();
        "force_dead": test_force_dead();
        "error_window": test_error_window();
        "credit_changes": test_credit_changes();
        "credit_recall": test_credit_recall();
        default: $fatal(1, "unknown test '%s'", name);
      endcase
      report("end");
    endtask
  endclass

endpackage
