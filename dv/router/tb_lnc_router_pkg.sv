// Router testbench classes

package tb_lnc_router_pkg;
  import lnc_pkg::*;

  localparam int unsigned FLIT_W = FLIT_W_DEFAULT;
  localparam int unsigned NUM_VC = NUM_VC_DEFAULT;
  localparam int unsigned NUM_RVC = NUM_RVC_DEFAULT;
  localparam int unsigned NVC = NUM_CLASSES * (NUM_VC + NUM_RVC);
  localparam int unsigned VC_DEPTH = VC_DEPTH_DEFAULT;
  localparam int unsigned RVC_DEPTH = RVC_DEPTH_DEFAULT;
  localparam int unsigned MESH_X = 4;
  localparam int unsigned MESH_Y = 4;
  localparam coord_t TILE = '{x: 4'd1, y: 4'd1};
  localparam int unsigned ID_LSB = HEAD_W;
  localparam int unsigned ID_W = 32;
  localparam int unsigned INDEX_LSB = ID_LSB + ID_W;
  localparam int unsigned INDEX_W = 16;
  localparam int QUEUE_LIMIT = 6;

  // Flits between the testbench and the router in one cycle
  typedef struct packed {
    logic [NUM_PORTS-1:0]             valid;
    flit_sb_t [NUM_PORTS-1:0]         sb;
    logic [NUM_PORTS-1:0][FLIT_W-1:0] data;
  } flits_t;

  typedef credit_msg_t [NUM_PORTS-1:0] credits_t;

  // One packet and the flits it must leave as
  class router_packet;
    int id;
    int in_port;
    int in_vc;
    int out_port;
    int length;
    head_t head;
    logic [FLIT_W-1:0] sent[$];
    logic [FLIT_W-1:0] expected[$];
    int start_cycle;
    int finish_cycle;
    head_t got_head;
  endclass

  // One flit seen at an output in capture mode
  typedef struct {
    int port;
    int cycle;
    flit_sb_t sb;
    logic [FLIT_W-1:0] data;
  } captured_t;

  // Test knobs
  class router_knobs;
    int inject_percent = 10;
    int max_length = 5;
    int single_percent = 30;
    int free_delay_min = 1;
    int free_delay_max = 6;
    bit one_vc = 1'b0;
    bit [NUM_PORTS-1:0] quiet = '0;
    bit inject = 1'b1;
    bit capture = 1'b0;
    bit [NUM_PORTS-1:0] stall = '0;
  endclass

  // Sources, sinks and scoreboard around one router
  class router_env;
    router_knobs knobs;
    fault_map_t faults;
    router_packet held[$];
    int cycle;
    int errors;
    int next_id;

    // Sources: one lane of packets per input VC
    router_packet lane[NUM_PORTS][NVC][$];
    int lane_sent[NUM_PORTS][NVC];
    int credits[NUM_PORTS][NVC];
    int depth[NUM_PORTS][NVC];
    int last_lane[NUM_PORTS];
    bit ready_history[NUM_PORTS][3];

    // Sinks: slots held downstream and credits to return
    int held_slots[NUM_PORTS][NVC];
    int sink_depth[NUM_PORTS][NVC];
    int free_due[NUM_PORTS][$];
    int free_vc[NUM_PORTS][$];
    int credit_queue[NUM_PORTS][$];
    router_packet receiving[NUM_PORTS][NVC];
    int receive_index[NUM_PORTS][NVC];

    // Scoreboard
    router_packet by_id[int];
    int order[NUM_PORTS][NVC][NUM_PORTS][$];
    int packets_sent;
    int packets_received;
    int flits_received;
    int b2b_heads;
    int aged_heads;
    int latency_sum;
    int latency_max;

    // Flits recorded in capture mode, where the scoreboard is off
    captured_t captured[$];

    // Recalls of the router's input pools, answered from the source's credits
    bit recall_held[NUM_PORTS][NVC];
    int recalls;
    int yields;

    // Outputs toward the router for the next cycle
    flits_t drive_flits;
    credits_t drive_credits;
    credits_t drive_answers;

    function new(router_knobs knobs);
      this.knobs = knobs;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NVC; v++) begin
          depth[p][v] = vc_is_recovery(VC_W'(v), NUM_VC, NUM_RVC) ? RVC_DEPTH : VC_DEPTH;
          credits[p][v] = (p == int'(PORT_LOCAL) && is_recovery(v)) ? 0 : depth[p][v];
          sink_depth[p][v] = depth[p][v];
        end
        ready_history[p] = '{default: 1'b1};
      end
      drive_flits = '0;
      drive_credits = '0;
      drive_answers = '0;
      recall_held = '{default: 1'b0};
      recalls = 0;
      yields = 0;
      faults = '0;
    endfunction

    static function bit is_recovery(int vc);
      return vc_is_recovery(VC_W'(vc), NUM_VC, NUM_RVC);
    endfunction

    static function int group_of(int vc);
      return 2 * int'(vc_class(VC_W'(vc), NUM_VC, NUM_RVC)) + int'(is_recovery(vc));
    endfunction

    function void fail(string text);
      errors++;
      $error("cycle %0d: %s", cycle, text);
    endfunction

    // Pick a destination that XY routing brings in through this port
    function coord_t pick_destination(int in_port);
      coord_t dst;
      do begin
        dst.x = COORD_W'($urandom_range(MESH_X - 1));
        dst.y = COORD_W'($urandom_range(MESH_Y - 1));
        case (port_e'(in_port))
          PORT_WEST: dst.x = (dst.x < TILE.x) ? TILE.x : dst.x;
          PORT_EAST: dst.x = (dst.x > TILE.x) ? TILE.x : dst.x;
          PORT_NORTH: begin
            dst.x = TILE.x;
            dst.y = (dst.y < TILE.y) ? TILE.y : dst.y;
          end
          PORT_SOUTH: begin
            dst.x = TILE.x;
            dst.y = (dst.y > TILE.y) ? TILE.y : dst.y;
          end
          default:   ;
        endcase
      end while (in_port == int'(PORT_LOCAL) && dst == TILE);
      return dst;
    endfunction

    // Expected head after this router
    function head_t expected_head(head_t head);
      head_t next = head;
      port_e out_port = xy_port(TILE, head.dst);
      next.age = (head.age == '1) ? head.age : head.age + 1'b1;
      next.fault_ahead = 1'b0;
      next.la_port = PORT_LOCAL;
      if (out_port != PORT_LOCAL) begin
        next.la_port = xy_port(neighbor(TILE, out_port), head.dst);
        if (next.la_port != PORT_LOCAL) begin
          next.fault_ahead = faults.neighbor_dead[mesh_index(out_port)][mesh_index(next.la_port)];
        end
      end
      return next;
    endfunction

    // Whether a head must stop here and switch to circuit mode
    function bit switches_here(head_t head);
      port_e out_port = xy_port(TILE, head.dst);
      if (out_port == PORT_LOCAL) return 1'b0;
      return head.fault_ahead || faults.own_dead[mesh_index(
          out_port
      )] || faults.neighbor_router_dead[mesh_index(
          out_port
      )];
    endfunction

    // Build one packet on an input VC
    function router_packet add_packet(int in_port, int vc, int length, coord_t dst,
                                      bit fault_ahead = 1'b0, int qos = -1, int age = -1);
      router_packet packet = new();
      packet.id = next_id++;
      packet.in_port = in_port;
      packet.in_vc = vc;
      packet.length = length;
      packet.head = '0;
      packet.head.dst = dst;
      packet.head.src = coord_t'($urandom_range(255));
      packet.head.mclass = vc_class(VC_W'(vc), NUM_VC, NUM_RVC);
      packet.head.qos = (qos < 0) ? 1'($urandom_range(1)) : 1'(qos);
      packet.head.age = (age < 0) ? AGE_W'($urandom_range((1 << AGE_W) - 1)) : AGE_W'(age);
      packet.head.ptype = PKT_DATA;
      packet.head.msg = msg_e'($urandom_range(4));
      packet.head.ret = ret_handle_t'($urandom_range(2047));
      packet.head.la_port = xy_port(TILE, dst);
      packet.head.fault_ahead = fault_ahead;
      packet.out_port = int'(packet.head.la_port);
      for (int k = 0; k < length; k++) begin
        logic [FLIT_W-1:0] data;
        for (int b = 0; b < FLIT_W; b += 32) data[b+:32] = $urandom();
        data[ID_LSB+:ID_W] = ID_W'(packet.id);
        data[INDEX_LSB+:INDEX_W] = INDEX_W'(k);
        if (k == 0) data[HEAD_W-1:0] = packet.head;
        packet.sent.push_back(data);
        if (k == 0) data[HEAD_W-1:0] = expected_head(packet.head);
        packet.expected.push_back(data);
      end
      if (switches_here(packet.head)) begin
        held.push_back(packet);
      end else begin
        by_id[packet.id] = packet;
        order[in_port][vc][packet.out_port].push_back(packet.id);
      end
      lane[in_port][vc].push_back(packet);
      return packet;
    endfunction

    function void add_random_packet(int in_port, int vc);
      int length = ($urandom_range(
          99
      ) < knobs.single_percent) ? 1 : $urandom_range(
          knobs.max_length, 2
      );
      void'(add_packet(in_port, vc, length, pick_destination(in_port)));
    endfunction

    // Choose a VC for a new packet at one input port
    function int pick_vc(int in_port);
      int   vc;
      logic mclass = $urandom_range(1);
      vc = normal_vc(mclass, $urandom_range(NUM_VC - 1), NUM_VC, NUM_RVC);
      return knobs.one_vc ? normal_vc(1'b0, 0, NUM_VC, NUM_RVC) : vc;
    endfunction

    // Check one flit that left the router
    function void receive(int out_port, flit_sb_t sb, logic [FLIT_W-1:0] data);
      int vc = int'(sb.vc);
      router_packet packet;
      head_t head = head_t'(data[HEAD_W-1:0]);
      // A probe flit takes no slot downstream and returns no credit.
      if (knobs.capture && sb.kind == FLIT_SINGLE && is_recovery(
              vc
          ) && head.ptype == PKT_PROBE) begin
        captured.push_back('{port: out_port, cycle: cycle, sb: sb, data: data});
        return;
      end
      flits_received++;
      if (vc >= NVC) begin
        fail($sformatf("port %0d flit on vc %0d", out_port, vc));
        return;
      end
      held_slots[out_port][vc]++;
      if (held_slots[out_port][vc] > sink_depth[out_port][vc]) begin
        fail($sformatf(
             "port %0d vc %0d overflowed its %0d slots", out_port, vc, sink_depth[out_port][vc]));
      end
      free_due[out_port].push_back(cycle + $urandom_range(knobs.free_delay_max, knobs.free_delay_min
                                   ));
      free_vc[out_port].push_back(vc);
      if (knobs.capture) begin
        captured.push_back('{port: out_port, cycle: cycle, sb: sb, data: data});
        return;
      end
      if (sb.poison) fail($sformatf("port %0d poisoned flit", out_port));

      if (sb.kind[0]) begin
        int id = int'(data[ID_LSB+:ID_W]);
        if (receiving[out_port][vc] != null) begin
          fail($sformatf(
               "port %0d vc %0d head of %0d inside packet %0d",
               out_port,
               vc,
               id,
               receiving[out_port][vc].id
               ));
        end
        if (!by_id.exists(id)) begin
          fail($sformatf("port %0d unknown or repeated packet %0d", out_port, id));
          return;
        end
        packet = by_id[id];
        if (packet.out_port != out_port) begin
          fail($sformatf("packet %0d left on port %0d, expected %0d", id, out_port, packet.out_port
               ));
        end
        if (group_of(vc) != group_of(packet.in_vc)) begin
          fail($sformatf("packet %0d moved from vc %0d to vc %0d", id, packet.in_vc, vc));
        end
        if (order[packet.in_port][packet.in_vc][packet.out_port].size() == 0
            || order[packet.in_port][packet.in_vc][packet.out_port][0] != id) begin
          fail($sformatf("packet %0d out of order on its input VC and route", id));
        end else begin
          void'(order[packet.in_port][packet.in_vc][packet.out_port].pop_front());
        end
        receiving[out_port][vc] = packet;
        receive_index[out_port][vc] = 0;
      end
      packet = receiving[out_port][vc];
      if (packet == null) begin
        fail($sformatf("port %0d vc %0d body flit outside a packet", out_port, vc));
        return;
      end
      if (receive_index[out_port][vc] >= packet.length) begin
        fail($sformatf("packet %0d longer than sent", packet.id));
        return;
      end
      // Accept the age steps that a head gained while it waited here
      if (sb.kind[0]) begin
        head_t want = head_t'(packet.expected[0][HEAD_W-1:0]);
        int waited = cycle - packet.start_cycle;
        logic [AGE_W-1:0] age_limit = age_add(
            want.age, AGE_W'((waited >> AGE_WAIT_W) > 15 ? 15 : (waited >> AGE_WAIT_W))
        );
        packet.got_head = head;
        if (head.age < want.age || head.age > age_limit) begin
          fail($sformatf(
               "packet %0d head age %0d after %0d cycles, expected %0d to %0d",
               packet.id,
               head.age,
               waited,
               want.age,
               age_limit
               ));
        end
        if (head.age != want.age) aged_heads++;
        head.age = want.age;
        data[HEAD_W-1:0] = head;
      end
      if (data !== packet.expected[receive_index[out_port][vc]]) begin
        fail($sformatf(
             "packet %0d flit %0d differs: %h, expected %h",
             packet.id,
             receive_index[out_port][vc],
             data[127:0],
             packet.expected[receive_index[out_port][vc]][127:0]
             ));
      end
      if (sb.kind[1] != (receive_index[out_port][vc] == packet.length - 1)) begin
        fail($sformatf(
             "packet %0d flit %0d has kind %0d", packet.id, receive_index[out_port][vc], sb.kind));
      end
      receive_index[out_port][vc]++;
      if (sb.kind[1]) begin
        int latency = cycle - packet.start_cycle;
        packet.finish_cycle = cycle;
        receiving[out_port][vc] = null;
        by_id.delete(packet.id);
        packets_received++;
        latency_sum += latency;
        if (latency > latency_max) latency_max = latency;
      end
    endfunction

    // Account for a credit message from the router
    function void take_credit(int in_port, credit_msg_t msg);
      int vc = int'(msg.vc);
      if (msg.op == CREDIT_NONE) return;
      if (vc >= NVC) begin
        fail($sformatf("port %0d credit for vc %0d", in_port, vc));
        return;
      end
      case (msg.op)
        CREDIT_RETURN: credits[in_port][vc]++;
        CREDIT_SHRINK: depth[in_port][vc]--;
        CREDIT_GROW: begin
          depth[in_port][vc]++;
          credits[in_port][vc]++;
        end
        CREDIT_RECALL: begin
          if (recall_held[in_port][vc]) fail($sformatf("port %0d vc %0d recalled twice", in_port, vc));
          recall_held[in_port][vc] = 1'b1;
          recalls++;
        end
        default: fail($sformatf("port %0d sent %s", in_port, msg.op.name()));
      endcase
      if (credits[in_port][vc] > depth[in_port][vc]) begin
        fail($sformatf(
             "port %0d vc %0d got %0d credits for depth %0d",
             in_port,
             vc,
             credits[in_port][vc],
             depth[in_port][vc]
             ));
      end
    endfunction

    // Send the next flit of one lane at each input port
    function void pick_flits(bit [NUM_PORTS-1:0] ready);
      drive_flits = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!ready[p]) continue;
        for (int k = 1; k <= NVC; k++) begin
          int v = (last_lane[p] + k) % NVC;
          router_packet packet;
          int index;
          if (lane[p][v].size() == 0 || credits[p][v] == 0) continue;
          packet = lane[p][v][0];
          index  = lane_sent[p][v];
          if (index == 0) begin
            packet.start_cycle = cycle + 1;
            packets_sent++;
          end
          drive_flits.valid[p] = 1'b1;
          drive_flits.data[p] = packet.sent[index];
          drive_flits.sb[p].vc = VC_W'(v);
          drive_flits.sb[p].poison = 1'b0;
          drive_flits.sb[p].kind = flit_kind_e'({index == packet.length - 1, index == 0});
          credits[p][v]--;
          lane_sent[p][v]++;
          if (lane_sent[p][v] == packet.length) begin
            void'(lane[p][v].pop_front());
            lane_sent[p][v] = 0;
            if (lane[p][v].size() != 0) b2b_heads++;
          end
          last_lane[p] = v;
          break;
        end
      end
    endfunction

    // Give a recalled credit back with a YIELD, one per port and cycle
    function void answer_recalls();
      drive_answers = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NVC; v++) begin
          if (drive_answers[p].op == CREDIT_NONE && recall_held[p][v] && credits[p][v] > 0) begin
            credits[p][v]--;
            depth[p][v]--;
            recall_held[p][v] = 1'b0;
            drive_answers[p] = '{op: CREDIT_YIELD, vc: VC_W'(v)};
            yields++;
          end
        end
      end
    endfunction

    // Free downstream slots and queue their credits
    function void free_slots();
      drive_credits = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (knobs.stall[p]) continue;
        for (int k = free_due[p].size() - 1; k >= 0; k--) begin
          if (free_due[p][k] <= cycle) begin
            held_slots[p][free_vc[p][k]]--;
            credit_queue[p].push_back(free_vc[p][k]);
            free_due[p].delete(k);
            free_vc[p].delete(k);
          end
        end
        if (credit_queue[p].size() != 0) begin
          drive_credits[p].op = CREDIT_RETURN;
          drive_credits[p].vc = VC_W'(credit_queue[p].pop_front());
        end
      end
    endfunction

    // Check one cycle and prepare the next
    function void step(flits_t out_flits, credits_t in_credits, bit [NUM_PORTS-1:0] link_ready);
      bit [NUM_PORTS-1:0] ready;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (out_flits.valid[p]) receive(p, out_flits.sb[p], out_flits.data[p]);
        take_credit(p, in_credits[p]);
      end
      if (knobs.inject) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          int vc;
          if (knobs.quiet[p] || $urandom_range(99) >= knobs.inject_percent) continue;
          vc = pick_vc(p);
          if (lane[p][vc].size() < QUEUE_LIMIT) add_random_packet(p, vc);
        end
      end
      cycle++;
      // A source may send in a cycle only if the link was ready two cycles before.
      for (int p = 0; p < NUM_PORTS; p++) begin
        ready[p] = ready_history[p][1];
        ready_history[p][1] = ready_history[p][0];
        ready_history[p][0] = link_ready[p];
      end
      pick_flits(ready);
      answer_recalls();
      free_slots();
    endfunction

    function bit drained();
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (free_due[p].size() != 0 || credit_queue[p].size() != 0) return 1'b0;
        for (int v = 0; v < NVC; v++) begin
          if (lane[p][v].size() != 0) return 1'b0;
        end
      end
      return by_id.size() == 0;
    endfunction

    // Check that every packet arrived and every credit came back
    function void check_idle();
      if (by_id.size() != 0) fail($sformatf("%0d packets never arrived", by_id.size()));
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NVC; v++) begin
          int expected = (p == int'(PORT_LOCAL) && is_recovery(v)) ? 0 : depth[p][v];
          if (credits[p][v] != expected) begin
            fail($sformatf(
                 "port %0d vc %0d holds %0d credits, expected %0d", p, v, credits[p][v], expected));
          end
          if (receiving[p][v] != null) fail($sformatf("port %0d vc %0d packet unfinished", p, v));
        end
      end
    endfunction
  endclass

endpackage
