// In-field slot test engine

module lnc_bist
  import lnc_pkg::*;
  import lnc_ibuf_pkg::*;
#(
    parameter int unsigned FLIT_W = FLIT_W_DEFAULT,
    parameter int unsigned NUM_VC = NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = NUM_RVC_DEFAULT,
    parameter int unsigned VC_DEPTH = VC_DEPTH_DEFAULT,
    parameter int unsigned RVC_DEPTH = RVC_DEPTH_DEFAULT,
    parameter bit LOCAL = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input mesh_cfg_t cfg,
    lnc_bist_if.engine bist,
    output logic event_retired
);

  localparam int unsigned NVC = NUM_CLASSES * (NUM_VC + NUM_RVC);
  localparam int unsigned SLOTS = pool_slot_count(NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL);
  localparam int unsigned SLOT_AW = slot_addr_w(NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL);
  localparam int unsigned WORD_W = slot_word_w(FLIT_W);
  localparam int unsigned TEST_W = WORD_W + SIDE_W;
  localparam int unsigned SIGNATURE_W = 32;
  localparam int unsigned TAKE_WAIT_W = 10;
  localparam int unsigned LAST_SLOT = SLOTS - 1;
  localparam int unsigned SLOT_SPAN = 1 << SLOT_AW;

  typedef enum logic [3:0] {
    BIST_IDLE,
    BIST_PICK,
    BIST_TAKE,
    BIST_ACCESS,
    BIST_DATA,
    BIST_RETAIN,
    BIST_RETIRE_CURRENT,
    BIST_RETIRE_PREVIOUS,
    BIST_RETURN_PREVIOUS,
    BIST_FLAGS
  } bist_state_e;

  typedef enum logic [3:0] {
    STEP_READ_ORIGINAL,
    STEP_WRITE_INVERSE,
    STEP_READ_INVERSE,
    STEP_RETAIN_INVERSE,
    STEP_REREAD_INVERSE,
    STEP_WRITE_ORIGINAL,
    STEP_READ_RESTORED,
    STEP_RETAIN_ORIGINAL,
    STEP_REREAD_ORIGINAL,
    STEP_READ_PREVIOUS,
    STEP_END
  } step_e;

  // Fold a slot's contents into the signature kept for its re-read
  function automatic logic [SIGNATURE_W-1:0] fold(logic [TEST_W-1:0] contents);
    logic [SIGNATURE_W-1:0] signature;
    logic [(TEST_W+SIGNATURE_W-1)/SIGNATURE_W*SIGNATURE_W-1:0] padded;
    padded = '0;
    padded[TEST_W-1:0] = contents;
    signature = '0;
    for (int unsigned k = 0; k < (TEST_W + SIGNATURE_W - 1) / SIGNATURE_W; k++) begin
      signature ^= padded[k*SIGNATURE_W+:SIGNATURE_W];
    end
    return signature;
  endfunction

  // Engine state
  bist_state_e state_q;
  step_e step_q;
  logic [15:0] period_q;
  logic [7:0] retain_q;
  logic [TAKE_WAIT_W-1:0] take_wait_q;
  logic take_cancel_q;
  logic [SLOTS-1:0] retired_q;
  logic [SLOT_SPAN-1:0] retired_padded;

  // Sweep order
  logic [SLOT_AW-1:0] sweep_slot_q;
  logic descending_q;
  logic priority_valid_q;
  logic priority_corrected_q;
  logic [SLOT_AW-1:0] priority_slot_q;
  logic priority_pick_q;

  // Slot under test and the one tested before it
  logic current_valid_q;
  logic [SLOT_AW-1:0] current_slot_q;
  logic [TEST_W-1:0] original_q;
  logic current_failed_q;
  logic previous_valid_q;
  logic [SLOT_AW-1:0] previous_slot_q;
  logic [SIGNATURE_W-1:0] previous_signature_q;
  logic previous_failed_q;

  // Flag check
  logic [VC_W-1:0] check_vc_q;
  logic flags_wrong;
  logic fail_port_q;

  // Decoded step
  logic [TEST_W-1:0] read_contents;
  logic [TEST_W-1:0] expected;
  logic [SLOT_AW-1:0] access_slot;
  logic step_write;
  logic step_retain;
  logic step_skipped;
  logic pick_bad;
  logic [SLOT_AW-1:0] pick_slot;
  logic period_done;
  logic retain_done;
  logic take_lapsed;
  logic retired_pulse;
  logic unused_cfg;

  // Decode the access of the current step
  assign read_contents = {bist.side_rdata, bist.rdata};
  assign step_write = (step_q == STEP_WRITE_INVERSE) || (step_q == STEP_WRITE_ORIGINAL);
  assign step_retain = (step_q == STEP_RETAIN_INVERSE) || (step_q == STEP_RETAIN_ORIGINAL);
  assign step_skipped = (step_q == STEP_READ_PREVIOUS) ? !previous_valid_q : !current_valid_q;
  assign access_slot = (step_q == STEP_READ_PREVIOUS) ? previous_slot_q : current_slot_q;

  always_comb begin
    case (step_q)
      STEP_WRITE_INVERSE, STEP_READ_INVERSE, STEP_REREAD_INVERSE: expected = ~original_q;
      default: expected = original_q;
    endcase
  end

  // Pick the next slot
  // A slot with a corrected error goes first. The sweep bounces between the
  // ends of the pool, so a pass runs up and the next one down.
  assign pick_slot = priority_pick_q ? priority_slot_q : sweep_slot_q;
  assign pick_bad = retired_padded[pick_slot] || (previous_valid_q && (pick_slot == previous_slot_q));

  // Pad the retired flags to every slot number
  // A number past the last slot reads as retired, so no pick passes the end.
  always_comb begin
    retired_padded = '1;
    retired_padded[SLOTS-1:0] = retired_q;
  end

  // Keep the fields of other units out of lint
  assign unused_cfg = ^{cfg.probe_ttl, cfg.detour_limit, cfg.k_distance, cfg.backoff_limit,
      cfg.heartbeat_timeout, cfg.replay_timeout, cfg.error_threshold, cfg.error_window,
      cfg.ni_timeout};

  assign period_done = period_q >= cfg.bist_period;
  assign take_lapsed = take_cancel_q && (take_wait_q == '1) && (bist.spares_free == '0);
  assign retain_done = retain_q >= cfg.bist_retention;

  // Check one VC's flags against its count and depth
  assign flags_wrong = (bist.check_empty != (bist.check_count == '0))
      || (bist.check_full != (bist.check_count == bist.check_depth))
      || (bist.check_count > bist.check_depth) || (bist.check_advertised > bist.check_depth);

  // Run the tests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= BIST_IDLE;
      step_q <= STEP_READ_ORIGINAL;
      period_q <= '0;
      retain_q <= '0;
      take_wait_q <= '0;
      take_cancel_q <= 1'b0;
      retired_q <= '0;
      sweep_slot_q <= '0;
      descending_q <= 1'b0;
      priority_valid_q <= 1'b0;
      priority_corrected_q <= 1'b0;
      priority_slot_q <= '0;
      priority_pick_q <= 1'b0;
      current_valid_q <= 1'b0;
      current_slot_q <= '0;
      original_q <= '0;
      current_failed_q <= 1'b0;
      previous_valid_q <= 1'b0;
      previous_slot_q <= '0;
      previous_signature_q <= '0;
      previous_failed_q <= 1'b0;
      check_vc_q <= '0;
      fail_port_q <= 1'b0;
      retired_pulse <= 1'b0;
    end else begin
      retired_pulse <= 1'b0;
      fail_port_q   <= 1'b0;
      if (!period_done) begin
        period_q <= period_q + 1'b1;
      end

      // Remember a slot with a corrected error
      // It replaces a slot waiting for a retry, which the sweep reaches again.
      if (bist.corrected_valid && !(priority_valid_q && priority_corrected_q)) begin
        priority_valid_q <= 1'b1;
        priority_corrected_q <= 1'b1;
        priority_slot_q <= bist.corrected_slot;
      end

      case (state_q)
        BIST_IDLE: begin
          current_failed_q  <= 1'b0;
          previous_failed_q <= 1'b0;
          if (!bist.port_failed) begin
            if (cfg.bist_enable && period_done) begin
              period_q <= '0;
              priority_pick_q <= priority_valid_q;
              state_q <= BIST_PICK;
            end else if (!cfg.bist_enable && previous_valid_q) begin
              current_valid_q <= 1'b0;
              step_q <= STEP_READ_PREVIOUS;
              state_q <= BIST_ACCESS;
            end
          end
        end

        // Step past retired slots and the slot still out from the last test
        BIST_PICK: begin
          if (bist.port_failed) begin
            state_q <= BIST_IDLE;
          end
          if (priority_pick_q) begin
            priority_valid_q <= 1'b0;
          end else if (descending_q) begin
            sweep_slot_q <= (sweep_slot_q == '0) ? SLOT_AW'(1) : sweep_slot_q - 1'b1;
            descending_q <= (sweep_slot_q != '0);
          end else begin
            sweep_slot_q <= (sweep_slot_q == SLOT_AW'(LAST_SLOT)) ?
                SLOT_AW'(LAST_SLOT - 1) : sweep_slot_q + 1'b1;
            descending_q <= (sweep_slot_q == SLOT_AW'(LAST_SLOT));
          end
          if (pick_bad || bist.port_failed) begin
            priority_pick_q <= 1'b0;
          end else begin
            current_slot_q <= pick_slot;
            take_wait_q <= '0;
            take_cancel_q <= 1'b0;
            state_q <= BIST_TAKE;
          end
        end

        // Give up a take that waits too long, and test the slot in a later pass
        // A take still waiting when the test is disabled is given up at once.
        BIST_TAKE: begin
          if (take_wait_q != '1) begin
            take_wait_q <= take_wait_q + 1'b1;
          end
          if ((take_wait_q == '1) || !cfg.bist_enable) begin
            take_cancel_q <= 1'b1;
          end
          if (bist.take_done) begin
            take_cancel_q <= 1'b0;
            current_valid_q <= !bist.take_skipped;
            step_q <= bist.take_skipped ? STEP_READ_PREVIOUS : STEP_READ_ORIGINAL;
            state_q <= BIST_ACCESS;

            // Fail the port when a slot known to be bad cannot be replaced even
            // with the previous slot back, and otherwise retry the slot next.
            // A take that ran out of time with no spare counts as not replaced,
            // because no VC of the port could lend a slot.
            if (bist.take_skipped && (!take_cancel_q || take_lapsed)) begin
              if (priority_pick_q && priority_corrected_q && !previous_valid_q) begin
                fail_port_q <= 1'b1;
              end else if (!take_cancel_q && !priority_valid_q) begin
                priority_valid_q <= 1'b1;
                priority_corrected_q <= priority_pick_q && priority_corrected_q;
                priority_slot_q <= current_slot_q;
              end
            end
          end
        end

        BIST_ACCESS: begin
          if (step_q == STEP_END) begin
            state_q <= BIST_RETIRE_CURRENT;
          end else if (step_skipped) begin
            step_q <= step_e'(step_q + 1'b1);
          end else if (step_retain) begin
            retain_q <= '0;
            state_q  <= BIST_RETAIN;
          end else if (!step_write) begin
            state_q <= BIST_DATA;
          end else if (bist.access_ready) begin
            step_q <= step_e'(step_q + 1'b1);
          end
        end

        // Hold a read until its data returns
        // The read grant decides late whether the RAM port is free, so the
        // engine waits for the registered data instead of the ready.
        BIST_DATA: begin
          if (bist.rdata_valid) begin
            // Start a slot never written from zero, so no unknown value is restored
            if (step_q == STEP_READ_ORIGINAL) begin
              original_q <= bist.rdata_written ? read_contents : '0;
            end else if (step_q == STEP_READ_PREVIOUS) begin
              previous_failed_q <= fold(read_contents) != previous_signature_q;
            end else if (read_contents != expected) begin
              current_failed_q <= 1'b1;
            end
            step_q  <= step_e'(step_q + 1'b1);
            state_q <= BIST_ACCESS;
          end
        end

        BIST_RETAIN: begin
          if (retain_done) begin
            step_q  <= step_e'(step_q + 1'b1);
            state_q <= BIST_ACCESS;
          end else begin
            retain_q <= retain_q + 1'b1;
          end
        end

        BIST_RETIRE_CURRENT: begin
          if (!(current_valid_q && current_failed_q)) begin
            state_q <= BIST_RETIRE_PREVIOUS;
          end else if (bist.retire_done) begin
            retired_q[current_slot_q] <= 1'b1;
            retired_pulse <= 1'b1;
            state_q <= BIST_RETIRE_PREVIOUS;
          end
        end

        BIST_RETIRE_PREVIOUS: begin
          if (!(previous_valid_q && previous_failed_q)) begin
            state_q <= BIST_RETURN_PREVIOUS;
          end else if (bist.retire_done) begin
            retired_q[previous_slot_q] <= 1'b1;
            retired_pulse <= 1'b1;
            state_q <= BIST_FLAGS;
          end
        end

        BIST_RETURN_PREVIOUS: begin
          if (!previous_valid_q || bist.return_done) begin
            state_q <= BIST_FLAGS;
          end
        end

        // Keep the slot just tested out until the next test has run beside it
        BIST_FLAGS: begin
          previous_valid_q <= current_valid_q && !current_failed_q;
          previous_slot_q <= current_slot_q;
          previous_signature_q <= fold(original_q);
          current_valid_q <= 1'b0;
          fail_port_q <= flags_wrong;
          check_vc_q <= (check_vc_q == VC_W'(NVC - 1)) ? '0 : check_vc_q + 1'b1;
          state_q <= BIST_IDLE;
        end

        default: state_q <= BIST_IDLE;
      endcase
    end
  end

  // Drive the test port
  assign bist.access_valid = ((state_q == BIST_ACCESS) && (step_q != STEP_END) && !step_skipped
      && !step_retain) || ((state_q == BIST_DATA) && !bist.rdata_valid);
  assign bist.access_write = step_write;
  assign bist.access_slot = access_slot;
  assign bist.access_wdata = expected[WORD_W-1:0];
  assign bist.access_side_wdata = expected[TEST_W-1:WORD_W];

  assign bist.take_valid = state_q == BIST_TAKE;
  assign bist.take_slot = current_slot_q;
  assign bist.take_cancel = take_cancel_q;
  assign bist.retire_valid = ((state_q == BIST_RETIRE_CURRENT) && current_valid_q && current_failed_q)
      || ((state_q == BIST_RETIRE_PREVIOUS) && previous_valid_q && previous_failed_q);
  assign bist.retire_slot = (state_q == BIST_RETIRE_CURRENT) ? current_slot_q : previous_slot_q;
  assign bist.return_valid = (state_q == BIST_RETURN_PREVIOUS) && previous_valid_q;
  assign bist.return_slot = previous_slot_q;

  assign bist.check_vc = check_vc_q;
  assign bist.fail_port = fail_port_q;
  assign event_retired = retired_pulse;

endmodule
