// Crossbar output unit

module lnc_xbar_out #(
    parameter int unsigned FLIT_W = lnc_pkg::FLIT_W_DEFAULT,
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    parameter int unsigned VC_DEPTH = lnc_pkg::VC_DEPTH_DEFAULT,
    parameter int unsigned RVC_DEPTH = lnc_pkg::RVC_DEPTH_DEFAULT,
    localparam int unsigned NVC = lnc_pkg::NUM_CLASSES * (NUM_VC + NUM_RVC)
) (
    input logic clk,
    input logic rst_n,

    // Flits read from the input ports in stage 3
    input logic [lnc_pkg::NUM_PORTS-1:0] in_valid,
    input lnc_pkg::flit_sb_t [lnc_pkg::NUM_PORTS-1:0] in_sb,
    input logic [lnc_pkg::NUM_PORTS-1:0][FLIT_W-1:0] in_data,

    // Allocation, credits and readiness of the port
    lnc_ovc_if.output_unit ovc,
    input logic [NVC-1:0] va_vc_hot,
    input logic [NVC-1:0] st_vc_hot,
    lnc_credit_if.rx credit,
    lnc_credit_if.tx answer,
    input logic ready,

    // Output register and probe flits
    lnc_flit_if.tx out,
    lnc_probe_out_if.datapath circuit
);
  import lnc_pkg::*;

  localparam int unsigned PORT_SPAN = 1 << PORT_W;

  // Input flits padded to every port number
  flit_sb_t [PORT_SPAN-1:0] in_sb_padded;
  logic [PORT_SPAN-1:0][FLIT_W-1:0] in_data_padded;

  // Switch grant for stage 3
  logic st_valid_q;
  port_e st_in_port_q;
  logic [VC_W-1:0] st_vc_q;

  // Downstream VC state
  logic [NVC-1:0] allocated;
  logic [NVC-1:0][DEPTH_W-1:0] counter;
  logic [NVC-1:0][DEPTH_W-1:0] depth;
  logic [NVC-1:0] vc_free;
  logic [NVC-1:0] credit_ok_q;
  logic [NVC-1:0] recall_q;
  logic [NVC-1:0] yield_q;
  logic [NVC-1:0] yield_taken;

  // Probe flit for stage 3
  logic probe_take;
  logic probe_q;
  logic [VC_W-1:0] probe_vc_q;
  head_t probe_head_q;
  logic [NVC-1:0] credit_full_q;

  // Output register
  logic out_valid_q;
  flit_sb_t out_sb_q;
  logic [FLIT_W-1:0] out_data_q;

  // Register the switch grant
  // The port and VC are only read with the valid bit, so they load in every
  // cycle and the late grant drives no enable.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      st_valid_q <= 1'b0;
      st_in_port_q <= PORT_LOCAL;
      st_vc_q <= '0;
    end else begin
      st_valid_q <= ovc.st_valid;
      st_in_port_q <= ovc.st_in_port;
      st_vc_q <= ovc.st_vc;
    end
  end

  // Update credits, depth and ownership of every VC
  // Grants arrive late in the cycle, so every next state is prepared from the
  // registers for both outcomes and the grant only selects between them.
  for (genvar w = 0; w < NVC; w++) begin : g_vc
    localparam logic [VC_W-1:0] VC = VC_W'(w);
    localparam bit RECOVERY = vc_is_recovery(VC, NUM_VC, NUM_RVC);
    localparam logic [DEPTH_W-1:0] RESET_DEPTH = DEPTH_W'(RECOVERY ? RVC_DEPTH : VC_DEPTH);

    logic granted;
    logic returned;
    logic shrink;
    logic grow;
    logic recall;
    logic gained;
    logic lost;
    logic give;
    logic recall_next;
    logic [DEPTH_W-1:0] headroom;
    logic [DEPTH_W-1:0] counter_kept;
    logic [DEPTH_W-1:0] counter_spent;
    logic [DEPTH_W-1:0] counter_next;
    logic [DEPTH_W-1:0] depth_next;
    logic credit_ok_kept;
    logic credit_ok_spent;
    logic credit_ok_next;
    logic full_next;
    logic allocated_next;

    // Decode the grant and the credit message
    assign granted = st_vc_hot[w];
    assign returned = credit.msg.op == CREDIT_RETURN && credit.msg.vc == VC;
    assign shrink = credit.msg.op == CREDIT_SHRINK && credit.msg.vc == VC;
    assign grow = credit.msg.op == CREDIT_GROW && credit.msg.vc == VC;
    assign recall = credit.msg.op == CREDIT_RECALL && credit.msg.vc == VC;
    assign gained = returned || grow;
    assign lost = returned || shrink;

    // Give a recalled credit back
    // A pending recall holds one credit back from the allocator, so the
    // credit it takes here is never granted in the same cycle.
    assign give = recall_q[w] && counter[w] != '0;
    assign recall_next = (recall_q[w] && !give) || recall;

    // Count credits and the advertised depth
    // Both outcomes of the late grant are prepared and the grant selects one.
    assign counter_kept = counter[w] + DEPTH_W'(gained) - DEPTH_W'(give);
    assign counter_spent = counter_kept - 1'b1;
    assign counter_next = granted ? counter_spent : counter_kept;

    assign depth_next = depth[w] - DEPTH_W'(shrink) + DEPTH_W'(grow) - DEPTH_W'(give);
    assign credit_ok_kept = counter_kept > DEPTH_W'(recall_next);
    assign credit_ok_spent = counter_spent > DEPTH_W'(recall_next) && counter_kept != '0;
    assign credit_ok_next = granted ? credit_ok_spent : credit_ok_kept;

    // A recovery VC is free again only with every credit back
    assign headroom = depth[w] - counter[w];
    assign full_next = (headroom == '0 && granted == lost)
        || (headroom == DEPTH_W'(1) && !granted && lost);

    // A single-flit packet takes and frees its VC in the same cycle. A normal
    // VC is free while nobody holds it, and a recovery VC, which only the
    // probe unit hands out, while every credit is back. A rerouted head gives
    // its VC back without a flit, so its credits stay as they are.
    assign allocated_next = (allocated[w] || va_vc_hot[w]) && !(granted && ovc.st_tail)
        && !ovc.release_hot[w];

    assign vc_free[w] = RECOVERY ? credit_full_q[w] : !allocated[w];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        allocated[w] <= 1'b0;
        counter[w] <= RESET_DEPTH;
        depth[w] <= RESET_DEPTH;
        credit_ok_q[w] <= 1'b1;
        credit_full_q[w] <= 1'b1;
        recall_q[w] <= 1'b0;
        yield_q[w] <= 1'b0;
      end else begin
        allocated[w] <= allocated_next;
        counter[w] <= counter_next;
        depth[w] <= depth_next;
        credit_ok_q[w] <= credit_ok_next;
        credit_full_q[w] <= full_next;
        recall_q[w] <= recall_next;
        yield_q[w] <= (yield_q[w] && !yield_taken[w]) || give;
      end
    end
  end

  // Send one YIELD per cycle, lowest VC first
  always_comb begin
    yield_taken = '0;
    answer.msg  = '{op: CREDIT_NONE, vc: '0};
    for (int v = NVC - 1; v >= 0; v--) begin
      if (yield_q[v]) begin
        yield_taken = '0;
        yield_taken[v] = 1'b1;
        answer.msg = '{op: CREDIT_YIELD, vc: VC_W'(v)};
      end
    end
  end

  assign ovc.vc_free = vc_free;
  assign ovc.credit_ok = credit_ok_q;
  assign ovc.port_ready = ready;
  assign circuit.credit_full = credit_full_q;

  // Take a probe flit in a cycle the allocator leaves free
  // The allocator grants nothing here while send_valid is high, so the probe
  // uses the output register in the next cycle and takes no credit.
  assign probe_take = circuit.send_valid && ready;
  assign circuit.send_ready = probe_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_q <= 1'b0;
      probe_vc_q <= '0;
      probe_head_q <= '0;
    end else begin
      probe_q <= probe_take;
      if (probe_take) begin
        probe_vc_q   <= circuit.send_vc;
        probe_head_q <= circuit.send_head;
      end
    end
  end

  // Pad the input flits
  // Port numbers past the last port read zeros, so the select of stage 3 never
  // passes the end of the inputs.
  always_comb begin
    in_sb_padded   = '0;
    in_data_padded = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      in_sb_padded[p]   = in_sb[p];
      in_data_padded[p] = in_data[p];
    end
  end

  // Select the granted input or the probe and rewrite the VC
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= st_valid_q || probe_q;
    end
  end

  always_ff @(posedge clk) begin
    if (st_valid_q) begin
      out_sb_q.kind <= in_sb_padded[st_in_port_q].kind;
      out_sb_q.poison <= in_sb_padded[st_in_port_q].poison;
      out_sb_q.vc <= st_vc_q;
      out_data_q <= in_data_padded[st_in_port_q];
    end else if (probe_q) begin
      out_sb_q.kind <= FLIT_SINGLE;
      out_sb_q.poison <= 1'b0;
      out_sb_q.vc <= probe_vc_q;
      out_data_q <= FLIT_W'(probe_head_q);
    end
  end

  assign out.valid = out_valid_q;
  assign out.sb = out_sb_q;
  assign out.data = out_data_q;

endmodule
