// Input VC ring and front state

module lnc_ibuf_vc
  import lnc_pkg::*;
  import lnc_ibuf_pkg::*;
#(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned SLOT_AW = 6,
    parameter int unsigned FIRST_SLOT = 0
) (
    input logic clk,
    input logic rst_n,

    input  logic                     write_valid,
    input  flit_kind_e               write_kind,
    input  port_e                    write_port,
    input  logic                     write_switch,
    input  logic                     write_qos,
    input  logic       [  AGE_W-1:0] write_age,
    output logic       [SLOT_AW-1:0] write_slot,

    input logic read_valid,

    input  logic hold,
    input  logic release_held,
    input  logic rewind,
    input  logic keep,
    input  logic settle,
    input  logic recall,
    output logic held_none,
    output logic room,

    output logic read_free_request,
    output logic free_pending,
    input  logic free_grant,

    output logic                     front_valid,
    output flit_kind_e               front_kind,
    output port_e                    front_port,
    output logic       [        1:0] front_prio,
    output logic                     front_switch,
    output logic       [SLOT_AW-1:0] front_slot,

    output logic  [SLOT_AW-1:0] ring_front_slot,
    input  side_t               ring_front_side,

    input  ring_op_e               ring_request,
    input  logic     [INDEX_W-1:0] ring_index,
    input  logic     [SLOT_AW-1:0] ring_slot,
    output ring_op_e               ring_op,
    output logic     [INDEX_W-1:0] ring_op_index,
    output logic     [SLOT_AW-1:0] ring_op_slot,
    output logic                   ring_applied,

    output logic [DEPTH_MAX-1:0]              entry_on,
    output logic [DEPTH_MAX-1:0]              entry_free,
    output logic [DEPTH_MAX-1:0][SLOT_AW-1:0] entry_slot,
    output logic [  INDEX_W-1:0]              read_index,
    output logic [  INDEX_W-1:0]              write_index,
    output logic                              pointer_empty,
    output logic                              pointer_full,
    output logic [  DEPTH_W-1:0]              count,
    output logic [  DEPTH_W-1:0]              ring_size,
    output logic                              flag_error
);

  localparam int unsigned ENTRY_AW = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;

  typedef logic [ENTRY_AW-1:0] index_t;

  // Ring state
  index_t next_q[ENTRIES];
  index_t prev_q[ENTRIES];
  index_t next_d[ENTRIES];
  index_t prev_d[ENTRIES];
  logic [ENTRIES-1:0] on_q;
  logic [ENTRIES-1:0] on_d;
  logic [ENTRIES-1:0] occupied_q;
  logic [ENTRIES-1:0] occupied_d;
  logic [SLOT_AW-1:0] map_q[ENTRIES];
  logic [SLOT_AW-1:0] map_d[ENTRIES];

  // Pointers and counts
  // The occupied run starts at base, holds the flits waiting for their free
  // (releasing), then the held flits from held_start, then the unread flits
  // from read up to write. Held flits wait for a circuit, or for at most two
  // cycles until their output link has taken the head they follow.
  index_t base_q;
  index_t held_start_q;
  index_t read_q;
  index_t write_q;
  index_t base_d;
  index_t held_start_d;
  index_t read_d;
  index_t write_d;
  logic full_q;
  logic full_d;
  logic [DEPTH_W-1:0] count_q;
  logic [DEPTH_W-1:0] count_d;
  logic [DEPTH_W-1:0] unread_q;
  logic [DEPTH_W-1:0] unread_d;
  logic [DEPTH_W-1:0] held_q;
  logic [DEPTH_W-1:0] held_d;
  logic [DEPTH_W-1:0] releasing_q;
  logic [DEPTH_W-1:0] releasing_d;
  logic [DEPTH_W-1:0] ring_size_q;
  logic [DEPTH_W-1:0] ring_size_d;
  logic room_q;
  logic tail_held_q;
  index_t insert_after;
  index_t insert_before;
  index_t write_entry;
  index_t op_index;
  logic [ENTRIES-1:0] removable;
  index_t remove_index;
  index_t remove_index_q;
  logic remove_go;
  logic insert_go;
  index_t write_next;
  logic full_after_write;
  logic target_empty;
  logic swap_go;
  logic swap_write;
  logic [SLOT_AW-1:0] write_slot_now;
  logic rewinding;
  logic read_held;
  logic read_deferred;
  logic free;
  logic settle_one;
  logic [DEPTH_W-1:0] held_left;

  // Front state
  logic front_valid_q;
  flit_kind_e front_kind_q;
  logic [SLOT_AW-1:0] front_slot_q;
  port_e route_port_q;
  logic route_switch_q;
  logic route_qos_q;
  logic [AGE_W-1:0] age_q;
  logic [WAIT_W-1:0] wait_q;
  logic [1:0] prio_q;
  index_t ring_front;
  logic age_step;

  // Front of the oldest held flit, restored by a rewind
  flit_kind_e held_kind_q;
  logic [SLOT_AW-1:0] held_slot_q;
  port_e held_port_q;
  logic held_switch_q;
  logic held_qos_q;
  logic [AGE_W-1:0] held_age_q;

  // Front of the second kept flit
  flit_kind_e second_kind_q;
  logic [SLOT_AW-1:0] second_slot_q;
  port_e second_port_q;
  logic second_switch_q;
  logic second_qos_q;
  logic [AGE_W-1:0] second_age_q;

  // Front state after the edge
  typedef struct packed {
    logic               valid;
    flit_kind_e         kind;
    logic [SLOT_AW-1:0] slot;
    port_e              port;
    logic               route_switch;
    logic               qos;
    logic [AGE_W-1:0]   age;
    logic [WAIT_W-1:0]  wait_count;
    logic [1:0]         prio;
  } front_t;

  front_t [1:0] front_next;
  front_t front_rewound;
  front_t [1:0] front_choice;
  front_t front_d;

  // Decide the ring change
  // A swap waits only until its entry holds no flit. When the entry is the
  // write entry, a write in the same cycle goes to the new slot, so the swap
  // never waits for the late write valid. A removal gives up the lowest entry
  // that held no flit and was not the write entry in the cycle before, if it
  // still is free, so that the slot it frees comes from a register.
  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      removable[i] = on_q[i] && !occupied_q[i] && (write_q != index_t'(i));
    end
    remove_index = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (removable[i]) remove_index = index_t'(i);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remove_index_q <= '0;
    end else begin
      remove_index_q <= remove_index;
    end
  end

  assign op_index = (ring_request == RING_REMOVE) ? remove_index_q : index_t'(ring_index);
  assign target_empty = on_q[op_index] && !occupied_q[op_index];
  assign swap_go = (ring_request == RING_SWAP) && target_empty;
  assign swap_write = swap_go && (write_q == op_index);

  // Write into the new entry during an insert
  // The entry an insert links in holds no flit and stands just before the
  // write entry, so a write in the same cycle can take it whatever the valid.
  assign write_entry = insert_go ? op_index : write_q;
  assign write_slot_now = (swap_write || insert_go) ? ring_slot : map_q[write_q];

  always_comb begin
    ring_op = RING_NONE;
    case (ring_request)
      RING_SWAP: begin
        if (swap_go) begin
          ring_op = RING_SWAP;
        end
      end
      RING_REMOVE: begin
        if (remove_go) begin
          ring_op = RING_REMOVE;
        end
      end
      RING_INSERT: begin
        ring_op = RING_INSERT;
      end
      default: ;
    endcase
  end

  // Decide removals and inserts from registers only
  // Neither waits for the write valid, so the ring links and the pointers
  // that follow them do not wait for it either.
  assign remove_go = (ring_request == RING_REMOVE) && removable[remove_index_q]
      && (ring_size_q > DEPTH_W'(1));
  assign insert_go = ring_request == RING_INSERT;

  assign ring_op_index = INDEX_W'(op_index);
  assign ring_op_slot = map_q[op_index];
  assign ring_applied = (ring_op == ring_request);

  // Update ring links
  always_comb begin
    next_d = next_q;
    prev_d = prev_q;
    on_d = on_q;
    map_d = map_q;
    insert_after = prev_q[write_q];
    insert_before = write_q;
    ring_size_d = ring_size_q;
    if (swap_go) begin
      map_d[op_index] = ring_slot;
    end
    if (remove_go) begin
      next_d[prev_q[op_index]] = next_q[op_index];
      prev_d[next_q[op_index]] = prev_q[op_index];
      on_d[op_index] = 1'b0;
      ring_size_d = ring_size_q - 1'b1;
    end

    // Link the new entry in just before the write entry, so it is never inside the occupied run
    if (insert_go) begin
      next_d[insert_after] = op_index;
      prev_d[op_index] = insert_after;
      next_d[op_index] = insert_before;
      prev_d[insert_before] = op_index;
      on_d[op_index] = 1'b1;
      map_d[op_index] = ring_slot;
      ring_size_d = ring_size_q + 1'b1;
    end
  end

  // Form the write pointer after a write without the write valid
  // A write never meets an insert's link change here, because a write during
  // an insert goes to the new entry and leaves the write entry in place.
  always_comb begin
    write_next = next_q[write_q];
    if (remove_go && (prev_q[op_index] == write_q)) begin
      write_next = next_q[op_index];
    end
  end

  assign full_after_write = write_next == base_q;

  // Classify the read
  // A read frees its slot at once only when nothing older waits for a free and
  // the credit channel is granted. Otherwise it joins the releasing run, or the
  // held run while hold or keep is set.
  assign rewinding = (rewind || recall) && (held_q != '0);
  assign read_held = read_valid && (hold || keep);
  assign read_free_request = read_valid && !hold && !keep && !release_held
      && (held_q == '0) && (releasing_q == '0);
  assign read_deferred = read_valid && !hold && !keep && !(read_free_request && free_grant);
  assign free_pending = releasing_q != '0;
  assign free = free_grant;

  // Settle kept flits
  // A settled head frees the flits read behind it, except a second kept
  // head, which waits for its own verdict.
  assign settle_one = settle && (held_q > DEPTH_W'(1)) && second_kind_q[0];

  always_comb begin
    if (release_held || (settle && !settle_one)) begin
      held_left = '0;
    end else if (settle_one) begin
      held_left = held_q - 1'b1;
    end else begin
      held_left = held_q;
    end
  end

  // Step pointers
  always_comb begin
    base_d = base_q;
    held_start_d = held_start_q;
    read_d = read_q;
    write_d = write_q;
    if (settle_one) begin
      held_start_d = next_q[held_start_q];
    end
    if (read_held && (held_left == '0)) begin
      held_start_d = read_q;
    end
    if (rewinding) begin
      read_d = held_start_q;
    end else if (read_valid) begin
      read_d = next_d[read_q];
    end
    if (free) begin
      base_d = next_d[base_q];
    end
    if (write_valid) begin
      write_d = write_next;
    end

    // Point at the new entry where it joins a run that ends at the write entry
    // Only the write pointer waits for the valid, which decides whether the
    // new entry is written or becomes the write entry.
    if (insert_go) begin
      write_d = write_valid ? write_q : op_index;
      if ((unread_q == '0) && !rewinding) begin
        read_d = op_index;
      end
      if (pointer_empty) begin
        base_d = op_index;
      end
    end
  end

  // Track the runs, full flag and occupancy
  always_comb begin
    if (insert_go) begin
      full_d = 1'b0;
    end else if (write_valid && !free) begin
      full_d = full_after_write;
    end else if (free && !write_valid) begin
      full_d = 1'b0;
    end else begin
      full_d = full_q;
    end

    occupied_d = occupied_q;
    if (free) begin
      occupied_d[base_q] = 1'b0;
    end
    if (write_valid) begin
      occupied_d[write_entry] = 1'b1;
    end

    count_d = count_q + DEPTH_W'(write_valid) - DEPTH_W'(free);

    if (rewinding) begin
      unread_d = unread_q + held_q + DEPTH_W'(write_valid);
      held_d   = '0;
    end else begin
      unread_d = unread_q + DEPTH_W'(write_valid) - DEPTH_W'(read_valid);
      held_d   = held_left + DEPTH_W'(read_held);
    end

    // A granted free takes the oldest releasing flit, or the read itself
    releasing_d = releasing_q + (held_q - held_left) + DEPTH_W'(read_deferred)
        - DEPTH_W'(free && (releasing_q != '0));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        next_q[i] <= index_t'((i + 1) % ENTRIES);
        prev_q[i] <= index_t'((i + ENTRIES - 1) % ENTRIES);
        map_q[i]  <= SLOT_AW'(FIRST_SLOT + i);
      end
      on_q <= '1;
      occupied_q <= '0;
      base_q <= '0;
      held_start_q <= '0;
      read_q <= '0;
      write_q <= '0;
      full_q <= 1'b0;
      count_q <= '0;
      unread_q <= '0;
      held_q <= '0;
      releasing_q <= '0;
      ring_size_q <= DEPTH_W'(ENTRIES);
      room_q <= 1'b1;
      tail_held_q <= 1'b0;
    end else begin
      next_q <= next_d;
      prev_q <= prev_d;
      map_q <= map_d;
      on_q <= on_d;
      occupied_q <= occupied_d;
      base_q <= base_d;
      held_start_q <= held_start_d;
      read_q <= read_d;
      write_q <= write_d;
      full_q <= full_d;
      count_q <= count_d;
      unread_q <= unread_d;
      held_q <= held_d;
      releasing_q <= releasing_d;
      ring_size_q <= ring_size_d;
      room_q <= count_d < ring_size_d;
      if (release_held || rewind || recall) begin
        tail_held_q <= 1'b0;
      end else if (read_valid && hold && front_kind_q[1]) begin
        tail_held_q <= 1'b1;
      end
    end
  end

  // Keep the front of the first held flit
  // When a settled head leaves a second kept head behind, that head becomes
  // the first.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_kind_q <= FLIT_BODY;
      held_slot_q <= SLOT_AW'(FIRST_SLOT);
      held_port_q <= PORT_LOCAL;
      held_switch_q <= 1'b0;
      held_qos_q <= 1'b0;
      held_age_q <= '0;
    end else if (read_held && (held_left == '0)) begin
      held_kind_q <= front_kind_q;
      held_slot_q <= front_slot_q;
      held_port_q <= route_port_q;
      held_switch_q <= route_switch_q;
      held_qos_q <= route_qos_q;
      held_age_q <= age_q;
    end else if (settle_one) begin
      held_kind_q <= second_kind_q;
      held_slot_q <= second_slot_q;
      held_port_q <= second_port_q;
      held_switch_q <= second_switch_q;
      held_qos_q <= second_qos_q;
      held_age_q <= second_age_q;
    end
  end

  // Keep the front of the second held flit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_kind_q <= FLIT_BODY;
      second_slot_q <= SLOT_AW'(FIRST_SLOT);
      second_port_q <= PORT_LOCAL;
      second_switch_q <= 1'b0;
      second_qos_q <= 1'b0;
      second_age_q <= '0;
    end else if (read_held && (held_left == DEPTH_W'(1))) begin
      second_kind_q <= front_kind_q;
      second_slot_q <= front_slot_q;
      second_port_q <= route_port_q;
      second_switch_q <= route_switch_q;
      second_qos_q <= route_qos_q;
      second_age_q <= age_q;
    end
  end

  // Prepare the front for both outcomes of the read grant
  // The grant comes late from allocation, so it only selects between two
  // states formed from the registers and the write. The written flit becomes
  // the front when the VC has no unread flit after this edge's read, and a head
  // that reaches the front loads the route state from its slot's sideband.
  assign ring_front = next_q[read_q];
  assign ring_front_slot = map_q[ring_front];
  assign age_step = front_valid_q && front_kind_q[0] && (wait_q == '1) && (age_q != '1);

  for (genvar outcome = 0; outcome < 2; outcome++) begin : g_outcome
    localparam bit READ = outcome == 1;

    logic from_input;
    logic from_ring;
    logic load;
    side_t new_side;
    logic [SLOT_AW-1:0] new_slot;

    assign from_input = write_valid && ((unread_q == '0) || ((unread_q == DEPTH_W'(1)) && READ));
    assign from_ring  = READ && (unread_q > DEPTH_W'(1));

    always_comb begin
      if (from_input) begin
        new_side.kind = write_kind;
        new_side.port = write_port;
        new_side.route_switch = write_switch;
        new_side.qos = write_qos;
        new_side.age = write_age;
        new_slot = write_slot_now;
      end else begin
        new_side = ring_front_side;
        new_slot = ring_front_slot;
      end
    end

    assign load = (from_input || from_ring) && new_side.kind[0];

    always_comb begin
      front_next[outcome].valid = (unread_q + DEPTH_W'(write_valid) - DEPTH_W'(READ)) != '0;
      front_next[outcome].kind = (from_input || from_ring) ? new_side.kind : front_kind_q;
      front_next[outcome].slot = (from_input || from_ring) ? new_slot : front_slot_q;
      front_next[outcome].port = load ? new_side.port : route_port_q;
      front_next[outcome].route_switch = load ? new_side.route_switch : route_switch_q;
      front_next[outcome].qos = load ? new_side.qos : route_qos_q;
      front_next[outcome].age = load ? new_side.age : age_q + AGE_W'(age_step);
      if (load) begin
        front_next[outcome].wait_count = '0;
      end else if (front_valid_q && front_kind_q[0]) begin
        front_next[outcome].wait_count = wait_q + 1'b1;
      end else begin
        front_next[outcome].wait_count = wait_q;
      end
      front_next[outcome].prio = prio_class(front_next[outcome].qos, front_next[outcome].age);
    end
  end

  // Restore the first held flit
  always_comb begin
    front_rewound.valid = 1'b1;
    front_rewound.kind = held_kind_q;
    front_rewound.slot = held_slot_q;
    front_rewound.port = held_port_q;
    front_rewound.route_switch = held_switch_q;
    front_rewound.qos = held_qos_q;
    front_rewound.age = held_age_q;
    front_rewound.wait_count = '0;
    front_rewound.prio = prio_class(held_qos_q, held_age_q);
  end

  // Let the late grant pick last
  // A read granted in the cycle of a rewind is undone by it, so both outcomes
  // carry the rewound front. The flit it sent goes to the killed hop.
  always_comb begin
    for (int outcome = 0; outcome < 2; outcome++) begin
      front_choice[outcome] = rewinding ? front_rewound : front_next[outcome];
    end
    front_d = read_valid ? front_choice[1] : front_choice[0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_valid_q <= 1'b0;
      front_kind_q <= FLIT_BODY;
      front_slot_q <= SLOT_AW'(FIRST_SLOT);
      route_port_q <= PORT_LOCAL;
      route_switch_q <= 1'b0;
      route_qos_q <= 1'b0;
      age_q <= '0;
      wait_q <= '0;
      prio_q <= '0;
    end else begin
      front_valid_q <= front_d.valid;
      front_kind_q <= front_d.kind;
      front_slot_q <= front_d.slot;
      route_port_q <= front_d.port;
      route_switch_q <= front_d.route_switch;
      route_qos_q <= front_d.qos;
      age_q <= front_d.age;
      wait_q <= front_d.wait_count;
      prio_q <= front_d.prio;
    end
  end

  // Drive front outputs
  // A held tail hides the front until the circuit is released or rewound.
  assign front_valid  = front_valid_q && !tail_held_q;
  assign front_kind   = front_kind_q;
  assign front_port   = route_port_q;
  assign front_prio   = prio_q;
  assign front_switch = route_switch_q;
  assign front_slot   = front_slot_q;
  assign write_slot   = write_slot_now;
  assign held_none    = (held_q == '0) && (releasing_q == '0);
  assign room         = room_q;

  // Drive entry status
  always_comb begin
    entry_on   = '0;
    entry_free = '0;
    entry_slot = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      entry_on[i]   = on_q[i];
      entry_free[i] = removable[i];
      entry_slot[i] = map_q[i];
    end
  end

  // Compare pointer flags and the runs with the count
  assign pointer_empty = (base_q == write_q) && !full_q;
  assign pointer_full = (base_q == write_q) && full_q;
  assign flag_error = (pointer_empty != (count_q == '0)) || (pointer_full != (count_q == ring_size_q))
      || (count_q != unread_q + held_q + releasing_q);

  assign read_index = INDEX_W'(read_q);
  assign write_index = INDEX_W'(write_q);
  assign count = count_q;
  assign ring_size = ring_size_q;

endmodule
