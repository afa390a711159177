// Slot pool testbench classes

package tb_lnc_ibuf_pkg;

  import lnc_pkg::*;
  import lnc_ibuf_pkg::*;

  `include "tb_lnc_ibuf_cfg.svh"

  localparam int unsigned TB_NVC = NUM_CLASSES * (TB_NUM_VC + TB_NUM_RVC);
  localparam int unsigned TB_SLOTS = pool_slot_count(
      TB_NUM_VC, TB_NUM_RVC, TB_VC_DEPTH, TB_RVC_DEPTH, TB_LOCAL
  );
  localparam int unsigned TB_SLOT_AW = slot_addr_w(
      TB_NUM_VC, TB_NUM_RVC, TB_VC_DEPTH, TB_RVC_DEPTH, TB_LOCAL
  );
  localparam int unsigned TB_WORD_W = slot_word_w(TB_FLIT_W);
  localparam int ERROR_LIMIT = 10;

  typedef logic [TB_FLIT_W-1:0] data_t;
  typedef logic [TB_WORD_W-1:0] word_t;

  // Slot count of a VC as the specification gives it
  function automatic int nominal_entries(int vc);
    bit recovery;
    recovery = vc_is_recovery(VC_W'(vc), TB_NUM_VC, TB_NUM_RVC);
    if (recovery && TB_LOCAL) return 0;
    return recovery ? TB_RVC_DEPTH : TB_VC_DEPTH;
  endfunction

  function automatic int first_slot(int vc);
    int first;
    first = 0;
    for (int v = 0; v < vc; v++) begin
      first += nominal_entries(v);
    end
    return first;
  endfunction

  function automatic logic [1:0] expected_prio(bit qos, int age);
    return {qos || (age == 15), age >= 8};
  endfunction

  function automatic data_t random_data();
    data_t data;
    for (int b = 0; b < TB_FLIT_W; b += 32) begin
      data[b+:32] = $urandom;
    end
    return data;
  endfunction

  function automatic word_t random_word();
    word_t word;
    for (int b = 0; b < TB_WORD_W; b++) begin
      word[b] = $urandom_range(1, 0);
    end
    return word;
  endfunction

  // One flit and what the model expects of it
  class tb_flit;
    flit_kind_e kind;
    int vc;
    data_t data;
    bit poison;
    port_e route_port;
    bit route_switch;
    bit qos;
    int age;
    int slot;
    bit expect_poisoned;
    bit expect_corrected;
  endclass

  // Service command or raw access, with its predicted messages
  class tb_command;
    bit raw;
    bit raw_write;
    command_e kind;
    int slot;
    credit_op_e message_op;
    int message_vc;
    bit message_expected;
    bit fails_port;
    bit skip_expected;
    int cancel_after;
    bit cancelled;
    bit shrink_seen;
    bit lend;
    bit lender[TB_NVC];
    int donor;
    bit grow_seen;
  endclass

  // Traffic, reference model and checks
  class tb_ibuf_env;
    virtual lnc_flit_if #(TB_FLIT_W) in_vif;
    virtual lnc_flit_if #(TB_FLIT_W) out_vif;
    virtual lnc_ivc_if #(TB_NVC) ivc_vif;
    virtual lnc_credit_if credit_vif;
    virtual lnc_credit_if answer_vif;
    virtual lnc_bist_if #(TB_SLOT_AW, TB_WORD_W, TB_NVC) bist_vif;
    virtual tb_lnc_ibuf_if tb_vif;
    virtual lnc_probe_in_if #(TB_NVC) circuit_vif;

    int cycle;
    int errors;

    // Logical FIFOs and front state
    tb_flit fifo[TB_NVC][$];
    port_e held_port[TB_NVC];
    bit held_switch[TB_NVC];
    bit held_qos[TB_NVC];
    int held_age[TB_NVC];
    int wait_count[TB_NVC];
    tb_flit pending_out[$];

    // Reads whose slot is not yet freed, and circuit holds
    int unfreed[TB_NVC];
    tb_flit held_flits[TB_NVC][$];
    bit tail_held[TB_NVC];
    bit hold[TB_NVC];
    port_e snap_port[TB_NVC];
    bit snap_switch[TB_NVC];
    bit snap_qos[TB_NVC];
    int snap_age[TB_NVC];
    int release_request;
    int rewind_request;
    int peek_percent;
    int count_peeks;
    int count_releases;
    int count_rewinds;
    int count_skipped;
    int count_cancelled;

    // Pool model before the running command, restored when it is cancelled
    int saved_map[TB_NVC][DEPTH_MAX];
    slot_state_e saved_state[TB_SLOTS];
    int saved_owner_vc[TB_SLOTS];
    int saved_owner_index[TB_SLOTS];

    // The test engine drives the test port instead of the model
    bit engine;

    // Upstream sender
    int credits[TB_NVC];
    int advertised[TB_NVC];
    int packet_left[TB_NVC];
    int writes_per_vc[TB_NVC];
    int credit_arriving;
    // Recalls held by the sender and credits on their way back
    bit answer_enable;
    int answer_delay_max;
    bit recall_held[TB_NVC];
    int recall_wait[TB_NVC];
    int recall_delay[TB_NVC];
    int yield_flight[TB_NVC];
    int giveback_expected[TB_NVC];
    int recall_open_vc;
    int recall_settle;
    int recall_sent_cycle;
    int recall_lend_cycles_max;
    int count_recalls;
    int count_yields;
    int count_recall_lends;
    int count_yields_taken;
    int count_givebacks;

    // Pool model
    int map_slot[TB_NVC][DEPTH_MAX];
    slot_state_e slot_model[TB_SLOTS];
    int owner_vc[TB_SLOTS];
    int owner_index[TB_SLOTS];
    bit fresh;
    int retired_count;
    bit port_failed_expected;
    int port_failed_cycle;

    // Service commands
    tb_command commands[$];
    tb_command active;
    int active_cycles;
    int idle_cycles;
    int check_vc;

    // Raw access
    bit access_active;
    bit access_write;
    int access_slot;
    word_t access_data;
    bit rdata_pending;
    bit rdata_compare;
    word_t rdata_expected;
    word_t raw_word[TB_SLOTS];
    bit raw_known[TB_SLOTS];

    // Forced faults
    int forced_slot;
    int forced_bits[$];
    bit forced_value[$];

    // Knobs
    int write_percent;
    int read_percent;
    int max_packet;
    int switch_percent;
    int poison_percent;
    int favored_vc;
    int favored_percent;
    bit write_enable[TB_NVC];
    bit read_enable[TB_NVC];

    // Statistics
    int count_writes;
    int count_reads;
    int count_commands;
    int count_shrinks;
    int count_grows;
    int count_corrected;
    int count_poisoned;
    int count_raw;
    int count_dropped;

    function new(virtual lnc_flit_if #(TB_FLIT_W) in_vif, virtual lnc_flit_if #(TB_FLIT_W) out_vif,
                 virtual lnc_ivc_if #(TB_NVC) ivc_vif, virtual lnc_credit_if credit_vif,
                 virtual lnc_credit_if answer_vif,
                 virtual lnc_bist_if #(TB_SLOT_AW, TB_WORD_W, TB_NVC) bist_vif,
                 virtual tb_lnc_ibuf_if tb_vif, virtual lnc_probe_in_if #(TB_NVC) circuit_vif);
      this.in_vif = in_vif;
      this.out_vif = out_vif;
      this.ivc_vif = ivc_vif;
      this.credit_vif = credit_vif;
      this.answer_vif = answer_vif;
      this.bist_vif = bist_vif;
      this.tb_vif = tb_vif;
      this.circuit_vif = circuit_vif;
      errors = 0;
      peek_percent = 0;
      engine = 1'b0;
      cycle = 0;
      write_percent = 60;
      read_percent = 60;
      max_packet = 5;
      switch_percent = 10;
      poison_percent = 2;
      favored_vc = 0;
      favored_percent = 0;
      forced_slot = -1;
      answer_enable = 1'b1;
      answer_delay_max = 4;
      count_recalls = 0;
      count_yields = 0;
      count_recall_lends = 0;
      count_yields_taken = 0;
      count_givebacks = 0;
      recall_lend_cycles_max = 0;
      for (int v = 0; v < TB_NVC; v++) begin
        write_enable[v] = (nominal_entries(v) > 0);
        read_enable[v]  = 1'b1;
      end
      reset_model();
    endfunction

    function void fail(string message);
      errors++;
      $error("cycle %0d: %s", cycle, message);
      if (errors >= ERROR_LIMIT) begin
        $fatal(1, "too many errors");
      end
    endfunction

    // Reset the model to the pool's reset state
    function void reset_model();
      int slot;
      slot = 0;
      for (int v = 0; v < TB_NVC; v++) begin
        fifo[v].delete();
        held_port[v] = PORT_LOCAL;
        held_switch[v] = 1'b0;
        held_qos[v] = 1'b0;
        held_age[v] = 0;
        wait_count[v] = 0;
        credits[v] = nominal_entries(v);
        advertised[v] = nominal_entries(v);
        packet_left[v] = 0;
        writes_per_vc[v] = 0;
        unfreed[v] = 0;
        held_flits[v].delete();
        tail_held[v] = 1'b0;
        hold[v] = 1'b0;
        recall_held[v] = 1'b0;
        recall_wait[v] = 0;
        recall_delay[v] = 0;
        yield_flight[v] = 0;
        giveback_expected[v] = 0;
        for (int i = 0; i < DEPTH_MAX; i++) begin
          map_slot[v][i] = -1;
        end
        for (int i = 0; i < nominal_entries(v); i++) begin
          map_slot[v][i] = slot;
          owner_vc[slot] = v;
          owner_index[slot] = i;
          slot_model[slot] = SLOT_USED;
          slot++;
        end
      end
      for (int s = slot; s < TB_SLOTS; s++) begin
        slot_model[s] = SLOT_SPARE;
        owner_vc[s] = -1;
        owner_index[s] = -1;
      end
      for (int s = 0; s < TB_SLOTS; s++) begin
        raw_known[s] = 1'b0;
      end
      credit_arriving = -1;
      recall_open_vc = -1;
      recall_settle = 0;
      recall_sent_cycle = 0;
      release_request = -1;
      rewind_request = -1;
      pending_out.delete();
      commands.delete();
      active = null;
      active_cycles = 0;
      idle_cycles = 0;
      access_active = 1'b0;
      rdata_pending = 1'b0;
      rdata_compare = 1'b0;
      fresh = 1'b1;
      retired_count = 0;
      port_failed_expected = 1'b0;
      port_failed_cycle = 0;
      check_vc = 0;
    endfunction

    // Drive idle inputs
    function void drive_idle();
      in_vif.valid = 1'b0;
      in_vif.sb = '0;
      in_vif.data = '0;
      tb_vif.route_port = PORT_LOCAL;
      tb_vif.route_switch = 1'b0;
      ivc_vif.read_valid = 1'b0;
      ivc_vif.read_vc = '0;
      answer_vif.msg = '{op: CREDIT_NONE, vc: '0};
      if (!engine) begin
        bist_vif.access_valid = 1'b0;
        bist_vif.access_write = 1'b0;
        bist_vif.access_slot = '0;
        bist_vif.access_wdata = '0;
        bist_vif.take_valid = 1'b0;
        bist_vif.take_slot = '0;
        bist_vif.return_valid = 1'b0;
        bist_vif.return_slot = '0;
        bist_vif.retire_valid = 1'b0;
        bist_vif.retire_slot = '0;
        bist_vif.check_vc = '0;
        bist_vif.take_cancel = 1'b0;
        bist_vif.access_side_wdata = '0;
        bist_vif.fail_port = 1'b0;
      end
      circuit_vif.hold = '0;
      circuit_vif.release_held = '0;
      circuit_vif.rewind = '0;
      circuit_vif.peek_grant = 1'b0;
      circuit_vif.peek_vc = '0;
    endfunction

    // Reset the pool and drive traffic from the first cycle after it
    task automatic reset_dut(int cycles);
      drive_idle();
      tb_vif.rst_n = 1'b0;
      repeat (cycles) @(posedge tb_vif.clk);
      #1;
      tb_vif.rst_n = 1'b1;
      reset_model();
      drive();
    endtask

    // Pool model queries
    function int ring_size(int vc);
      int size;
      size = 0;
      for (int i = 0; i < nominal_entries(vc); i++) begin
        if (map_slot[vc][i] >= 0) size++;
      end
      return size;
    endfunction

    function int ring_vcs();
      int vcs;
      vcs = 0;
      for (int v = 0; v < TB_NVC; v++) begin
        if (nominal_entries(v) > 0) vcs++;
      end
      return vcs;
    endfunction

    function int occupied(int vc);
      return fifo[vc].size() + held_flits[vc].size() + unfreed[vc];
    endfunction

    function int spare_count();
      int spares;
      spares = 0;
      for (int s = 0; s < TB_SLOTS; s++) begin
        if (slot_model[s] == SLOT_SPARE) spares++;
      end
      return spares;
    endfunction

    function int lowest_spare();
      for (int s = 0; s < TB_SLOTS; s++) begin
        if (slot_model[s] == SLOT_SPARE) return s;
      end
      return -1;
    endfunction

    function int random_used_slot(int vc);
      int choices[$];
      for (int i = 0; i < nominal_entries(vc); i++) begin
        if (map_slot[vc][i] >= 0) choices.push_back(map_slot[vc][i]);
      end
      if (choices.size() == 0) return -1;
      return choices[$urandom_range(choices.size()-1, 0)];
    endfunction

    function int random_slot_in(slot_state_e state);
      int choices[$];
      for (int s = 0; s < TB_SLOTS; s++) begin
        if (slot_model[s] == state) choices.push_back(s);
      end
      if (choices.size() == 0) return -1;
      return choices[$urandom_range(choices.size()-1, 0)];
    endfunction

    // Tell whether a recall is open or its depth changes are still settling
    function bit recall_quiet();
      bit quiet;
      quiet = (recall_open_vc < 0) && (recall_settle == 0);
      for (int v = 0; v < TB_NVC; v++) begin
        if (recall_held[v] || yield_flight[v] != 0 || giveback_expected[v] != 0) quiet = 1'b0;
      end
      return quiet;
    endfunction

    // Name the VC a lending take recalls from, the deepest that can lend
    function int recall_pick();
      int pick;
      pick = -1;
      for (int v = 0; v < TB_NVC; v++) begin
        if (advertised[v] >= 2 && (pick < 0 || advertised[v] > advertised[pick])) pick = v;
      end
      return pick;
    endfunction

    // Predict a take by the specification's rules
    function void predict_take(tb_command command);
      int s;
      int vc;
      int index;
      int spare;
      int donor;
      s = command.slot;
      if (slot_model[s] == SLOT_SPARE) begin
        slot_model[s] = SLOT_OUT;
        return;
      end
      if (slot_model[s] != SLOT_USED) return;
      fresh = 1'b0;
      vc = owner_vc[s];
      index = owner_index[s];
      spare = lowest_spare();
      if (spare >= 0) begin
        map_slot[vc][index] = spare;
        slot_model[spare] = SLOT_USED;
        owner_vc[spare] = vc;
        owner_index[spare] = index;
      end else begin
        // Any VC with two credits may lend; the first to free one does
        donor = 0;
        for (int v = 0; v < TB_NVC; v++) begin
          command.lender[v] = advertised[v] >= 2;
          if (command.lender[v]) donor++;
        end
        if (donor == 0) begin
          command.skip_expected = 1'b1;
          return;
        end
        command.lend = 1'b1;
        command.message_expected = 1'b1;
        command.message_op = CREDIT_SHRINK;
        command.message_vc = -1;
        return;
      end
      slot_model[s] = SLOT_OUT;
      owner_vc[s] = -1;
      owner_index[s] = -1;
    endfunction

    // Find the entry of a VC that the pool took out of its ring
    function int lent_entry(int vc);
      int found;
      found = -1;
      for (int i = 0; i < nominal_entries(vc); i++) begin
        if (map_slot[vc][i] >= 0 && tb_vif.entry_on[vc][i] !== 1'b1) begin
          if (found >= 0) fail($sformatf("VC %0d lost two entries in one take", vc));
          found = i;
        end
      end
      return found;
    endfunction

    // Check that a lent slot held no flit
    function void check_lent_empty(int vc, int slot);
      foreach (fifo[vc][k])
      if (fifo[vc][k].slot == slot) fail($sformatf("lent slot %0d holds a flit", slot));
      foreach (held_flits[vc][k]) begin
        if (held_flits[vc][k].slot == slot)
          fail($sformatf("lent slot %0d holds a held flit", slot));
      end
    endfunction

    // Complete a take that borrowed a slot from another VC
    // The tested entry now maps to the lent slot, unless the lent entry was the
    // tested entry itself.
    function void resolve_lend(tb_command command);
      int s;
      int vc;
      int index;
      int lent;
      int lent_index;
      s = command.slot;
      vc = owner_vc[s];
      index = owner_index[s];
      if (!command.shrink_seen) begin
        fail($sformatf("take of slot %0d done without a SHRINK", s));
        return;
      end
      lent_index = lent_entry(command.donor);
      if (command.donor == vc && lent_index == index) begin
        map_slot[vc][index] = -1;
      end else begin
        lent = int'(tb_vif.entry_slot[vc][index]);
        if (lent_index < 0 || map_slot[command.donor][lent_index] != lent) begin
          fail($sformatf(
               "entry %0d of VC %0d maps to slot %0d, which VC %0d did not lend",
               index,
               vc,
               lent,
               command.donor
               ));
          return;
        end
        check_lent_empty(command.donor, lent);
        map_slot[command.donor][lent_index] = -1;
        map_slot[vc][index] = lent;
        owner_vc[lent] = vc;
        owner_index[lent] = index;
      end
      slot_model[s] = SLOT_OUT;
      owner_vc[s] = -1;
      owner_index[s] = -1;
    endfunction

    // Undo a cancelled take, keeping a lent slot among the spares
    function void resolve_cancel(tb_command command);
      int lent_index;
      int lent;
      map_slot = saved_map;
      slot_model = saved_state;
      owner_vc = saved_owner_vc;
      owner_index = saved_owner_index;
      if (command.lend && command.shrink_seen && !command.grow_seen) begin
        lent_index = lent_entry(command.donor);
        if (lent_index < 0) begin
          fail($sformatf(
               "cancelled take kept the SHRINK of VC %0d without taking an entry", command.donor));
          return;
        end
        lent = map_slot[command.donor][lent_index];
        check_lent_empty(command.donor, lent);
        map_slot[command.donor][lent_index] = -1;
        slot_model[lent] = SLOT_SPARE;
        owner_vc[lent] = -1;
        owner_index[lent] = -1;
      end
    endfunction

    function void predict_return(tb_command command);
      int s;
      int grow;
      int grow_size;
      int index;
      s = command.slot;
      if (slot_model[s] != SLOT_OUT) return;
      grow = -1;
      grow_size = DEPTH_MAX + 1;
      for (int v = 0; v < TB_NVC; v++) begin
        if (ring_size(v) < nominal_entries(v) && ring_size(v) < grow_size) begin
          grow = v;
          grow_size = ring_size(v);
        end
      end
      raw_known[s] = 1'b0;
      if (grow < 0) begin
        slot_model[s] = SLOT_SPARE;
        return;
      end
      index = -1;
      for (int i = nominal_entries(grow) - 1; i >= 0; i--) begin
        if (map_slot[grow][i] < 0) index = i;
      end
      map_slot[grow][index] = s;
      slot_model[s] = SLOT_USED;
      owner_vc[s] = grow;
      owner_index[s] = index;
      command.message_expected = 1'b1;
      command.message_op = CREDIT_GROW;
      command.message_vc = grow;
    endfunction

    function void predict_retire(tb_command command);
      if (slot_model[command.slot] == SLOT_OUT || slot_model[command.slot] == SLOT_SPARE) begin
        slot_model[command.slot] = SLOT_RETIRED;
        raw_known[command.slot]  = 1'b0;
        retired_count++;
        if (int'(TB_SLOTS) - retired_count < ring_vcs()) command.fails_port = 1'b1;
      end
    endfunction

    function void queue_command(command_e kind, int slot);
      tb_command command;
      command = new();
      command.raw = 1'b0;
      command.raw_write = 1'b0;
      command.kind = kind;
      command.slot = slot;
      command.message_expected = 1'b0;
      command.fails_port = 1'b0;
      command.skip_expected = 1'b0;
      command.cancel_after = -1;
      command.cancelled = 1'b0;
      command.shrink_seen = 1'b0;
      command.lend = 1'b0;
      command.donor = -1;
      command.grow_seen = 1'b0;
      commands.push_back(command);
    endfunction

    function void queue_raw(bit write, int slot);
      tb_command command;
      command = new();
      command.raw = 1'b1;
      command.raw_write = write;
      command.kind = COMMAND_TAKE;
      command.slot = slot;
      command.message_expected = 1'b0;
      command.fails_port = 1'b0;
      commands.push_back(command);
    endfunction

    // Check a command against the slot state that the pool requires
    function bit command_allowed(tb_command command);
      unique case (command.kind)
        COMMAND_TAKE: return slot_model[command.slot] != SLOT_RETIRED;
        COMMAND_RETURN: return slot_model[command.slot] == SLOT_OUT;
        default: return slot_model[command.slot] inside {SLOT_OUT, SLOT_SPARE};
      endcase
    endfunction

    function bit busy();
      return (active != null) || (commands.size() != 0) || access_active || rdata_pending;
    endfunction

    // Check the outputs after a clock edge
    function void check_outputs();
      tb_flit expected;
      credit_msg_t message;
      bit freed;

      // Out flit
      if (pending_out.size() != 0) begin
        expected = pending_out.pop_front();
        if (out_vif.valid !== 1'b1) begin
          fail("read flit missing on out");
        end else begin
          if (out_vif.sb.kind !== expected.kind) begin
            fail($sformatf(
                 "VC %0d out kind %s, expected %s",
                 expected.vc,
                 out_vif.sb.kind.name(),
                 expected.kind.name()
                 ));
          end
          if (out_vif.sb.vc !== VC_W'(expected.vc)) begin
            fail($sformatf("out VC %0d, expected %0d", out_vif.sb.vc, expected.vc));
          end
          if (expected.expect_poisoned) begin
            if (out_vif.sb.poison !== 1'b1) fail("flit from the faulty slot is not poisoned");
            if (tb_vif.event_poisoned !== 1'b1) fail("poison event missing");
          end else begin
            if (out_vif.data !== expected.data) begin
              fail($sformatf("VC %0d data mismatch", expected.vc));
            end
            if (out_vif.sb.poison !== expected.poison) begin
              fail($sformatf(
                   "VC %0d poison %b, expected %b", expected.vc, out_vif.sb.poison, expected.poison
                   ));
            end
            if (tb_vif.event_poisoned !== 1'b0) fail("unexpected poison event");
          end
          if (expected.expect_corrected) begin
            if (tb_vif.event_corrected !== 1'b1) fail("corrected event missing");
            if (bist_vif.corrected_valid !== 1'b1 || bist_vif.corrected_slot !== TB_SLOT_AW'(expected.slot)) begin
              fail($sformatf(
                   "corrected slot %0d, expected %0d", bist_vif.corrected_slot, expected.slot));
            end
          end else if (!engine && !expected.expect_poisoned && tb_vif.event_corrected !== 1'b0) begin
            fail("unexpected corrected event");
          end
          if (tb_vif.event_corrected === 1'b1) count_corrected++;
          if (tb_vif.event_poisoned === 1'b1) count_poisoned++;
        end
      end else if (out_vif.valid !== 1'b0) begin
        fail("unexpected flit on out");
      end else if (tb_vif.event_corrected !== 1'b0 || tb_vif.event_poisoned !== 1'b0) begin
        fail("error event without a read");
      end

      // Credit invariant, then the message
      message = credit_vif.msg;
      for (int v = 0; v < TB_NVC; v++) begin
        freed = (message.vc == VC_W'(v)) &&
            (message.op == CREDIT_RETURN || message.op == CREDIT_SHRINK);
        if (credits[v] + yield_flight[v] + fifo[v].size() + held_flits[v].size() + unfreed[v] !=
            advertised[v]) begin
          fail($sformatf(
               "VC %0d credits %0d + yields %0d + unread %0d + held %0d + unfreed %0d != depth %0d",
               v,
               credits[v],
               yield_flight[v],
               fifo[v].size(),
               held_flits[v].size(),
               unfreed[v],
               advertised[v]
               ));
        end
        if (freed) begin
          if (unfreed[v] == 0) fail($sformatf("VC %0d freed a slot that holds no read flit", v));
          else unfreed[v]--;
        end
      end

      // Take up a YIELD in the pool, which lends it or gives it back
      if (recall_settle > 0) recall_settle--;
      if (tb_vif.yield_valid === 1'b1) begin
        int yield_vc;
        recall_settle = 3;
        count_yields_taken++;
        yield_vc = int'(tb_vif.yield_vc);
        if (yield_flight[yield_vc] == 0) begin
          fail($sformatf("pool took a YIELD of VC %0d that was not sent", yield_vc));
        end else begin
          yield_flight[yield_vc]--;
          advertised[yield_vc]--;
        end
        recall_open_vc = -1;
        if (tb_vif.recall_lent === 1'b1) begin
          count_recall_lends++;
          if (cycle - recall_sent_cycle > recall_lend_cycles_max) begin
            recall_lend_cycles_max = cycle - recall_sent_cycle;
          end
          if (active != null && active.lend && !active.shrink_seen) begin
            active.shrink_seen = 1'b1;
            active.donor = yield_vc;
            active.message_expected = 1'b0;
          end else if (!engine) begin
            fail($sformatf("recalled credit of VC %0d lent outside a waiting take", yield_vc));
          end
        end else begin
          giveback_expected[yield_vc]++;
        end
      end

      if (message.op != CREDIT_NONE && int'(message.vc) >= TB_NVC) begin
        fail($sformatf("credit message for VC %0d out of range", message.vc));
      end else if (message.op == CREDIT_RECALL) begin
        if (!engine && (active == null || !active.lend)) begin
          fail($sformatf("RECALL on VC %0d outside a lending take", message.vc));
        end
        if (recall_open_vc >= 0) begin
          fail($sformatf("second RECALL while VC %0d is open", recall_open_vc));
        end
        if (advertised[message.vc] < 2) begin
          fail($sformatf(
               "RECALL on VC %0d, which advertises %0d", message.vc, advertised[message.vc]));
        end
        recall_open_vc = int'(message.vc);
        recall_sent_cycle = cycle;
        recall_held[message.vc] = 1'b1;
        recall_wait[message.vc] = 0;
        recall_delay[message.vc] = $urandom_range(answer_delay_max, 0);
        count_recalls++;
      end else if (message.op == CREDIT_YIELD) begin
        fail($sformatf("YIELD on VC %0d from the pool", message.vc));
      end else if (message.op == CREDIT_GROW && giveback_expected[message.vc] > 0) begin
        giveback_expected[message.vc]--;
        recall_settle = 3;
        advertised[message.vc]++;
        credit_arriving = int'(message.vc);
        count_givebacks++;
        count_grows++;
      end else begin
        if (message.op == CREDIT_SHRINK && int'(message.vc) == recall_open_vc) begin
          fail($sformatf("SHRINK on VC %0d while its RECALL is open", message.vc));
        end
        unique case (message.op)
          CREDIT_RETURN: credit_arriving = int'(message.vc);
          CREDIT_SHRINK, CREDIT_GROW: begin
            if (!engine && active != null && active.lend) begin
              // A lending take: one SHRINK from a lender, and a GROW back only after a cancel
              if (message.op == CREDIT_SHRINK && !active.shrink_seen && active.lender[message.vc]) begin
                active.shrink_seen = 1'b1;
                active.donor = int'(message.vc);
                active.message_expected = 1'b0;
              end else if (message.op == CREDIT_GROW && active.cancelled && active.shrink_seen &&
                           !active.grow_seen && active.donor == int'(message.vc)) begin
                active.grow_seen = 1'b1;
              end else begin
                fail($sformatf(
                     "unexpected %s on VC %0d during a lending take", message.op.name(), message.vc
                     ));
              end
            end else if (!engine && active != null && active.cancelled && !active.shrink_seen &&
                message.op == CREDIT_SHRINK && active.message_vc == int'(message.vc)) begin
              active.shrink_seen = 1'b1;
              active.message_expected = 1'b1;
              active.message_op = CREDIT_GROW;
            end else if (!engine && (active == null || !active.message_expected ||
                active.message_op != message.op || active.message_vc != int'(message.vc))) begin
              fail($sformatf("unexpected %s on VC %0d", message.op.name(), message.vc));
            end else if (!engine) begin
              active.message_expected = 1'b0;
              if (message.op == CREDIT_SHRINK) active.shrink_seen = 1'b1;
              if (message.op == CREDIT_SHRINK && active.cancelled) begin
                active.message_expected = 1'b1;
                active.message_op = CREDIT_GROW;
              end
            end
            if (message.op == CREDIT_SHRINK) begin
              advertised[message.vc]--;
              count_shrinks++;
            end else begin
              advertised[message.vc]++;
              credit_arriving = int'(message.vc);
              count_grows++;
            end
          end
          default: ;
        endcase
      end

      // Front state
      for (int v = 0; v < TB_NVC; v++) begin
        if (circuit_vif.held_none[v] !== (held_flits[v].size() == 0 && unfreed[v] == 0)) begin
          fail($sformatf(
               "VC %0d held_none %b, held %0d unfreed %0d",
               v,
               circuit_vif.held_none[v],
               held_flits[v].size(),
               unfreed[v]
               ));
        end
        if (active == null && idle_cycles > 1 && recall_quiet() && nominal_entries(
                v
            ) > 0 && tb_vif.vc_room[v] !==
                (fifo[v].size() + held_flits[v].size() + unfreed[v] < ring_size(
                v
            ))) begin
          fail($sformatf(
               "VC %0d vc_room %b with %0d of %0d entries in use",
               v,
               tb_vif.vc_room[v],
               fifo[v].size() + held_flits[v].size() + unfreed[v],
               ring_size(
                   v
               )
               ));
        end
        if (ivc_vif.front_valid[v] !== (fifo[v].size() != 0 && !tail_held[v])) begin
          fail($sformatf(
               "VC %0d front_valid %b, expected %b",
               v,
               ivc_vif.front_valid[v],
               fifo[v].size() != 0 && !tail_held[v]
               ));
        end else if (fifo[v].size() != 0) begin
          if (ivc_vif.front_kind[v] !== fifo[v][0].kind) begin
            fail($sformatf(
                 "VC %0d front_kind %s, expected %s",
                 v,
                 ivc_vif.front_kind[v].name(),
                 fifo[v][0].kind.name()
                 ));
          end
          if (ivc_vif.front_port[v] !== held_port[v] || ivc_vif.front_switch[v] !== held_switch[v]) begin
            fail($sformatf(
                 "VC %0d front route %s/%b, expected %s/%b",
                 v,
                 ivc_vif.front_port[v].name(),
                 ivc_vif.front_switch[v],
                 held_port[v].name(),
                 held_switch[v]
                 ));
          end
          if (ivc_vif.front_prio[v] !== expected_prio(held_qos[v], held_age[v])) begin
            fail($sformatf(
                 "VC %0d front_prio %0d, expected %0d",
                 v,
                 ivc_vif.front_prio[v],
                 expected_prio(
                     held_qos[v], held_age[v]
                 )
                 ));
          end
        end
      end

      if (!engine) begin
        // Service commands
        if (bist_vif.take_done === 1'b1 || bist_vif.return_done === 1'b1 ||
            bist_vif.retire_done === 1'b1) begin
          if (active == null) begin
            fail("done without a command");
          end else if ((active.kind == COMMAND_TAKE && bist_vif.take_done !== 1'b1) ||
                       (active.kind == COMMAND_RETURN && bist_vif.return_done !== 1'b1) ||
                       (active.kind == COMMAND_RETIRE && bist_vif.retire_done !== 1'b1)) begin
            fail("done of the wrong command");
          end else begin
            if (active.lend && active.cancelled) begin
              active.message_expected = 1'b0;
            end
            if (active.message_expected) begin
              fail($sformatf(
                   "%s of slot %0d done before its %s on VC %0d",
                   active.kind.name(),
                   active.slot,
                   active.message_op.name(),
                   active.message_vc
                   ));
            end
            if (active.kind == COMMAND_TAKE && !active.cancelled &&
              bist_vif.take_skipped !== active.skip_expected) begin
              fail($sformatf(
                   "take of slot %0d skipped %b, expected %b",
                   active.slot,
                   bist_vif.take_skipped,
                   active.skip_expected
                   ));
            end
            if (bist_vif.take_skipped === 1'b1) count_skipped++;
            if (active.cancelled && bist_vif.take_skipped === 1'b1) begin
              resolve_cancel(active);
              count_cancelled++;
            end else if (active.lend) begin
              resolve_lend(active);
            end
            if (active.fails_port) begin
              port_failed_expected = 1'b1;
              port_failed_cycle = cycle + 2;
            end
            count_commands++;
            active = null;
            idle_cycles = 0;
          end
        end

        // Pool status while no command runs
        if (active == null) begin
          idle_cycles++;
        end
        if (active == null && idle_cycles > 1 && recall_quiet()) begin
          if (int'(bist_vif.spares_free) != spare_count()) begin
            fail($sformatf("spares_free %0d, expected %0d", bist_vif.spares_free, spare_count()));
          end
          if (bist_vif.check_empty !== (occupied(
                  check_vc
              ) == 0) || bist_vif.check_full !== (occupied(
                  check_vc
              ) == ring_size(
                  check_vc
              )) || int'(bist_vif.check_count) != occupied(
                  check_vc
              ) || int'(bist_vif.check_depth) != ring_size(
                  check_vc
              ) || int'(bist_vif.check_advertised) != advertised[check_vc]) begin
            fail($sformatf(
                 "flag check of VC %0d: full %b empty %b count %0d depth %0d advertised %0d",
                 check_vc,
                 bist_vif.check_full,
                 bist_vif.check_empty,
                 bist_vif.check_count,
                 bist_vif.check_depth,
                 bist_vif.check_advertised
                 ));
          end
          if (int'(bist_vif.retired) != retired_count) begin
            fail($sformatf("retired %0d, expected %0d", bist_vif.retired, retired_count));
          end
          for (int v = 0; v < TB_NVC; v++) begin
            if (int'(bist_vif.depths[v]) != advertised[v]) begin
              fail($sformatf(
                   "depth of VC %0d is %0d, expected %0d", v, bist_vif.depths[v], advertised[v]));
            end
          end
          if (advertised[check_vc] != ring_size(check_vc)) begin
            fail($sformatf(
                 "VC %0d advertises %0d with %0d slots",
                 check_vc,
                 advertised[check_vc],
                 ring_size(
                     check_vc
                 )
                 ));
          end
        end

        // Raw read data
        if (rdata_pending) begin
          if (bist_vif.rdata_valid !== 1'b1) begin
            fail("raw read data missing");
          end else if (rdata_compare && bist_vif.rdata !== rdata_expected) begin
            fail($sformatf("raw read of slot %0d differs from the word written", access_slot));
          end
          rdata_pending = 1'b0;
          count_raw++;
        end else if (bist_vif.rdata_valid !== 1'b0) begin
          fail("unexpected raw read data");
        end
      end

      // Port failure
      if (!port_failed_expected && tb_vif.port_failed !== 1'b0) begin
        fail("port failed unexpectedly");
      end
      if (port_failed_expected && cycle >= port_failed_cycle && tb_vif.port_failed !== 1'b1) begin
        fail("port failure not reported");
      end
    endfunction

    // Apply one edge to a VC's front state
    function void advance_front(int vc, tb_flit front_before, bit head_before);
      tb_flit front_after;
      front_after = (fifo[vc].size() != 0) ? fifo[vc][0] : null;
      if (front_after != null && front_after != front_before && front_after.kind[0]) begin
        held_port[vc] = front_after.route_port;
        held_switch[vc] = front_after.route_switch;
        held_qos[vc] = front_after.qos;
        held_age[vc] = front_after.age;
        wait_count[vc] = 0;
      end else if (head_before) begin
        if (wait_count[vc] == 15 && held_age[vc] != 15) held_age[vc]++;
        wait_count[vc] = (wait_count[vc] + 1) % 16;
      end
    endfunction

    // Build the next flit of a VC's packet
    function tb_flit next_flit(int vc);
      tb_flit flit;
      head_t head;
      int length;
      flit = new();
      flit.vc = vc;
      flit.data = random_data();
      flit.poison = ($urandom_range(99, 0) < poison_percent);
      flit.route_port = port_e'($urandom_range(4, 0));
      flit.route_switch = ($urandom_range(99, 0) < switch_percent);
      flit.qos = 1'b0;
      flit.age = 0;
      if (packet_left[vc] == 0) begin
        length = $urandom_range(max_packet, 1);
        packet_left[vc] = length;
        head = head_t'(flit.data[HEAD_W-1:0]);
        head.qos = $urandom_range(1, 0);
        head.age = $urandom_range(15, 0);
        flit.data[HEAD_W-1:0] = head;
        flit.qos = head.qos;
        flit.age = head.age;
        flit.kind = (length == 1) ? FLIT_SINGLE : FLIT_HEAD;
      end else begin
        flit.kind = (packet_left[vc] == 1) ? FLIT_TAIL : FLIT_BODY;
      end
      packet_left[vc]--;
      flit.slot = fresh ? first_slot(vc) + (writes_per_vc[vc] % nominal_entries(vc)) : -1;
      flit.expect_poisoned = 1'b0;
      flit.expect_corrected = 1'b0;
      if (forced_slot >= 0 && flit.slot == forced_slot) begin
        for (int k = 0; k < forced_bits.size(); k++) begin
          flit.data[forced_bits[k]] = !forced_value[k];
        end
        flit.expect_poisoned  = (forced_bits.size() == 2);
        flit.expect_corrected = (forced_bits.size() == 1);
      end
      return flit;
    endfunction

    // Drive the inputs of the coming edge and update the model
    task automatic drive();
      int candidates[$];
      int read_vc;
      int write_vc;
      tb_flit flit;
      tb_flit front_before[TB_NVC];
      bit head_before[TB_NVC];
      bit access_go;
      int released_vc;

      for (int v = 0; v < TB_NVC; v++) begin
        front_before[v] = (fifo[v].size() != 0) ? fifo[v][0] : null;
        head_before[v]  = (front_before[v] != null) && front_before[v].kind[0];
      end

      // Release or rewind the held flits of one VC
      circuit_vif.release_held = '0;
      circuit_vif.rewind = '0;
      released_vc = -1;
      if (release_request >= 0) begin
        released_vc = release_request;
        circuit_vif.release_held[release_request] = 1'b1;
        hold[release_request] = 1'b0;
        unfreed[release_request] += held_flits[release_request].size();
        held_flits[release_request].delete();
        tail_held[release_request] = 1'b0;
        count_releases++;
        release_request = -1;
      end
      if (rewind_request >= 0) begin
        circuit_vif.rewind[rewind_request] = 1'b1;
        if (held_flits[rewind_request].size() != 0) begin
          while (held_flits[rewind_request].size() != 0) begin
            fifo[rewind_request].push_front(held_flits[rewind_request].pop_back());
          end
          held_port[rewind_request] = snap_port[rewind_request];
          held_switch[rewind_request] = snap_switch[rewind_request];
          held_qos[rewind_request] = snap_qos[rewind_request];
          held_age[rewind_request] = snap_age[rewind_request];
          wait_count[rewind_request] = 0;
          front_before[rewind_request] = fifo[rewind_request][0];
          head_before[rewind_request] = 1'b0;
        end
        tail_held[rewind_request] = 1'b0;
        count_rewinds++;
      end
      for (int v = 0; v < TB_NVC; v++) begin
        circuit_vif.hold[v] = hold[v];
      end

      // Grant a read or a peek
      read_vc = -1;
      if ($urandom_range(99, 0) < read_percent) begin
        for (int v = 0; v < TB_NVC; v++) begin
          if (fifo[v].size() != 0 && read_enable[v] && !tail_held[v] && v != rewind_request &&
            v != released_vc) begin
            candidates.push_back(v);
          end
        end
        if (candidates.size() != 0) begin
          read_vc = candidates[$urandom_range(candidates.size()-1, 0)];
        end
      end
      rewind_request = -1;
      ivc_vif.read_valid = (read_vc >= 0);
      ivc_vif.read_vc = (read_vc >= 0) ? VC_W'(read_vc) : VC_W'($urandom_range(TB_NVC - 1, 0));
      circuit_vif.peek_grant = 1'b0;
      circuit_vif.peek_vc = VC_W'($urandom_range(TB_NVC - 1, 0));
      if (read_vc >= 0 && $urandom_range(99, 0) < peek_percent) begin
        circuit_vif.peek_grant = 1'b1;
        circuit_vif.peek_vc = VC_W'(read_vc);
        pending_out.push_back(fifo[read_vc][0]);
        count_peeks++;
      end else if (read_vc >= 0) begin
        flit = fifo[read_vc].pop_front();
        pending_out.push_back(flit);
        if (hold[read_vc]) begin
          if (held_flits[read_vc].size() == 0) begin
            snap_port[read_vc] = held_port[read_vc];
            snap_switch[read_vc] = held_switch[read_vc];
            snap_qos[read_vc] = held_qos[read_vc];
            snap_age[read_vc] = held_age[read_vc];
          end
          held_flits[read_vc].push_back(flit);
          if (flit.kind[1]) tail_held[read_vc] = 1'b1;
        end else begin
          unfreed[read_vc]++;
        end
        count_reads++;
      end

      // Send a flit
      write_vc = -1;
      candidates.delete();
      if ($urandom_range(99, 0) < write_percent) begin
        for (int v = 0; v < TB_NVC; v++) begin
          if (credits[v] > 0 && write_enable[v]) candidates.push_back(v);
        end
        if (candidates.size() != 0) begin
          write_vc = candidates[$urandom_range(candidates.size()-1, 0)];
        end
        if (credits[favored_vc] > 0 && write_enable[favored_vc] && $urandom_range(
                99, 0
            ) < favored_percent) begin
          write_vc = favored_vc;
        end
      end
      if (write_vc >= 0) begin
        flit = next_flit(write_vc);
        in_vif.valid = 1'b1;
        in_vif.sb.kind = flit.kind;
        in_vif.sb.vc = VC_W'(write_vc);
        in_vif.sb.poison = flit.poison;
        in_vif.data = flit.data;
        tb_vif.route_port = flit.route_port;
        tb_vif.route_switch = flit.route_switch;
        fifo[write_vc].push_back(flit);
        credits[write_vc]--;
        writes_per_vc[write_vc]++;
        count_writes++;
      end else begin
        in_vif.valid = 1'b0;
        in_vif.sb = '0;
        in_vif.data = random_data();
        tb_vif.route_port = port_e'($urandom_range(4, 0));
        tb_vif.route_switch = $urandom_range(1, 0);
      end

      // Answer a recall from a credit left after this cycle's write
      answer_vif.msg = '{op: CREDIT_NONE, vc: '0};
      for (int v = 0; v < TB_NVC; v++) begin
        if (recall_held[v]) recall_wait[v]++;
      end
      for (int v = 0; v < TB_NVC; v++) begin
        if (answer_vif.msg.op == CREDIT_NONE && recall_held[v] && answer_enable &&
            recall_wait[v] > recall_delay[v] && credits[v] > 0) begin
          credits[v]--;
          yield_flight[v]++;
          recall_held[v] = 1'b0;
          answer_vif.msg = '{op: CREDIT_YIELD, vc: VC_W'(v)};
          count_yields++;
        end
      end

      for (int v = 0; v < TB_NVC; v++) begin
        advance_front(v, front_before[v], head_before[v]);
      end

      if (!engine) begin
        // Issue a service command or a raw access in order
        if (active == null && commands.size() != 0 && !access_active && !rdata_pending) begin
          if (commands[0].raw && slot_model[commands[0].slot] == SLOT_USED) begin
            void'(commands.pop_front());
          end else if (commands[0].raw) begin
            access_active = 1'b1;
            access_write  = commands[0].raw_write;
            access_slot   = commands[0].slot;
            access_data   = random_word();
            void'(commands.pop_front());
          end else if (!command_allowed(commands[0])) begin
            // Drop a command that an earlier one made invalid, as the test
            // engine must, because the pool would take it as a bad request.
            void'(commands.pop_front());
            count_dropped++;
          end else begin
            active = commands.pop_front();
            active_cycles = 0;
            saved_map = map_slot;
            saved_state = slot_model;
            saved_owner_vc = owner_vc;
            saved_owner_index = owner_index;
            unique case (active.kind)
              COMMAND_TAKE: predict_take(active);
              COMMAND_RETURN: predict_return(active);
              default: predict_retire(active);
            endcase
          end
        end
        bist_vif.take_valid = (active != null) && (active.kind == COMMAND_TAKE);
        bist_vif.return_valid = (active != null) && (active.kind == COMMAND_RETURN);
        bist_vif.retire_valid = (active != null) && (active.kind == COMMAND_RETIRE);
        bist_vif.take_slot = (active != null) ? TB_SLOT_AW'(active.slot) : '0;
        bist_vif.take_cancel = 1'b0;
        if (active != null && active.kind == COMMAND_TAKE && active.cancel_after >= 0 &&
            active_cycles >= active.cancel_after) begin
          bist_vif.take_cancel = 1'b1;
          if (!active.cancelled) begin
            active.cancelled = 1'b1;
            if (!active.lend) begin
              active.message_expected = active.shrink_seen;
              active.message_op = CREDIT_GROW;
            end
          end
        end
        bist_vif.return_slot = bist_vif.take_slot;
        bist_vif.retire_slot = bist_vif.take_slot;
        if (active != null) begin
          active_cycles++;
          if (active_cycles > 20000) begin
            fail($sformatf("%s of slot %0d never completes", active.kind.name(), active.slot));
            active = null;
          end
        end

        // Hold a raw access
        bist_vif.access_valid = access_active;
        bist_vif.access_write = access_write;
        bist_vif.access_slot = TB_SLOT_AW'(access_slot);
        bist_vif.access_wdata = access_data;

        // Step the flag check
        check_vc = (check_vc + 1) % TB_NVC;
        bist_vif.check_vc = VC_W'(check_vc);
      end

      // Take up the credit that arrived with this cycle's message
      if (credit_arriving >= 0) begin
        credits[credit_arriving]++;
        credit_arriving = -1;
      end

      if (!engine) begin
        // Sample the access handshake
        #1;
        access_go = access_active && (access_write ? !in_vif.valid : !ivc_vif.read_valid);
        if (access_active && bist_vif.access_ready !== access_go) begin
          fail($sformatf("access_ready %b, expected %b", bist_vif.access_ready, access_go));
        end
        if (access_go) begin
          access_active = 1'b0;
          if (access_write) begin
            raw_word[access_slot]  = access_data;
            raw_known[access_slot] = 1'b1;
          end else begin
            rdata_pending  = 1'b1;
            rdata_compare  = raw_known[access_slot];
            rdata_expected = raw_word[access_slot];
          end
        end
      end
    endtask

    task automatic step();
      @(posedge tb_vif.clk);
      #1;
      cycle++;
      check_outputs();
      drive();
    endtask

    task automatic run(int cycles);
      repeat (cycles) step();
    endtask

    // Stop traffic and let every VC drain
    task automatic drain(int limit);
      int saved_write;
      int saved_read;
      int waited;
      bit empty;
      saved_write  = write_percent;
      saved_read   = read_percent;
      read_percent = 100;
      for (int v = 0; v < TB_NVC; v++) begin
        read_enable[v] = 1'b1;
      end
      close_packets(limit);
      write_percent = 0;
      waited = 0;
      do begin
        step();
        waited++;
        empty = 1'b1;
        for (int v = 0; v < TB_NVC; v++) begin
          if (fifo[v].size() != 0 || packet_left[v] != 0 || unfreed[v] != 0) empty = 1'b0;
          if (held_flits[v].size() != 0) empty = 1'b0;
        end
      end while ((!empty || busy()) && waited < limit);
      if (!empty || busy()) fail("pool did not drain");
      write_percent = saved_write;
      read_percent  = saved_read;
    endtask

    // Finish open packets so that every VC ends on a tail
    task automatic close_packets(int limit);
      int waited;
      bit open;
      int saved_percent;
      int saved_read;
      bit saved_enable[TB_NVC];
      bit saved_read_enable[TB_NVC];
      saved_percent = write_percent;
      saved_read = read_percent;
      saved_enable = write_enable;
      saved_read_enable = read_enable;
      write_percent = 100;
      if (read_percent < 30) read_percent = 30;
      for (int v = 0; v < TB_NVC; v++) begin
        if (packet_left[v] != 0) read_enable[v] = 1'b1;
      end
      waited = 0;
      do begin
        for (int v = 0; v < TB_NVC; v++) begin
          write_enable[v] = (packet_left[v] != 0);
        end
        step();
        waited++;
        open = 1'b0;
        for (int v = 0; v < TB_NVC; v++) begin
          if (packet_left[v] != 0) open = 1'b1;
        end
      end while (open && waited < limit);
      if (open) fail("open packets did not close");
      write_percent = saved_percent;
      read_percent  = saved_read;
      write_enable  = saved_enable;
      read_enable   = saved_read_enable;
    endtask

    function void report(string label);
      $display(
          "[%0d] %s: writes %0d reads %0d commands %0d dropped %0d shrinks %0d grows %0d recalls %0d lent %0d given back %0d corrected %0d poisoned %0d raw %0d spares %0d errors %0d",
          cycle, label, count_writes, count_reads, count_commands, count_dropped, count_shrinks,
          count_grows, count_recalls, count_recall_lends, count_givebacks, count_corrected,
          count_poisoned, count_raw, spare_count(), errors);
    endfunction

  endclass

endpackage
