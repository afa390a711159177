// Mesh-side injection

module lnc_axi_ni_inject #(
    parameter int FLIT_W = 256,
    parameter int NUM_VC = 2,
    parameter int NUM_RVC = 3,
    parameter int VC_DEPTH = 8,
    parameter int SOURCES = 4,
    parameter logic [SOURCES-1:0] SOURCE_CLASS = '0
) (
    input logic clk,
    input logic rst_n,

    // Packet sources
    input  logic                [SOURCES-1:0]             src_valid,
    input  lnc_pkg::flit_kind_e [SOURCES-1:0]             src_kind,
    input  logic                [SOURCES-1:0][FLIT_W-1:0] src_data,
    input  logic                [SOURCES-1:0]             src_abort,
    output logic                [SOURCES-1:0]             src_take,
    output logic                [SOURCES-1:0]             src_active,

    // Router local input
    lnc_flit_if.tx   inject,
    lnc_credit_if.rx inject_credit
);

  import lnc_pkg::*;
  import lnc_ni_pkg::*;

  localparam int VCS = NUM_CLASSES * NUM_VC;
  localparam int VC_INDEX_W = (NUM_VC > 1) ? $clog2(NUM_VC) : 1;
  localparam int CREDIT_W = DEPTH_W + 1;

  logic [VC_INDEX_W-1:0] bound_vc[SOURCES];
  logic [CREDIT_W-1:0] credit[VCS];
  logic [CREDIT_W-1:0] credit_up[VCS];
  logic [CREDIT_W-1:0] credit_down[VCS];
  logic [VCS-1:0] vc_busy;
  logic [VCS-1:0] vc_ready;
  logic [SOURCES-1:0] eligible;
  logic [SOURCES-1:0] grant;
  logic [VC_INDEX_W-1:0] head_vc[SOURCES];
  logic [SOURCES-1:0] head_vc_ok;
  logic [SOURCES-1:0] bound_ready;
  logic [VC_INDEX_W-1:0] send_vc_index[SOURCES];
  logic [SOURCES-1:0] poison_tail;
  logic [SOURCES-1:0] abort_held;
  logic send;
  logic win_class;
  logic [VC_INDEX_W-1:0] win_vc_index;
  logic win_poison;
  flit_kind_e win_kind;
  logic [FLIT_W-1:0] win_data;
  logic [VCS-1:0] credit_back;
  logic [VCS-1:0] sent_vc;

  // Flat index of a normal VC
  function automatic int unsigned flat_vc(logic mclass, logic [VC_INDEX_W-1:0] index);
    return int'(mclass) * NUM_VC + int'(index);
  endfunction

  // Mark VCs held by a packet in progress
  always_comb begin
    vc_busy = '0;
    for (int s = 0; s < SOURCES; s++) begin
      for (int v = 0; v < VCS; v++) begin
        if (src_active[s] && (flat_vc(SOURCE_CLASS[s], bound_vc[s]) == v)) begin
          vc_busy[v] = 1'b1;
        end
      end
    end
    for (int v = 0; v < VCS; v++) begin
      vc_ready[v] = (credit[v] != '0);
    end
  end

  // Find sources that can send this cycle
  // VCs are compared instead of indexed, so an index past the last VC reads
  // as not ready.
  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      bound_ready[s] = 1'b0;
      for (int v = 0; v < VCS; v++) begin
        if (flat_vc(SOURCE_CLASS[s], bound_vc[s]) == v) begin
          bound_ready[s] = vc_ready[v];
        end
      end
      head_vc[s] = '0;
      head_vc_ok[s] = 1'b0;
      for (int i = NUM_VC - 1; i >= 0; i--) begin
        if (!vc_busy[flat_vc(
                SOURCE_CLASS[s], VC_INDEX_W'(i)
            )] && vc_ready[flat_vc(
                SOURCE_CLASS[s], VC_INDEX_W'(i)
            )]) begin
          head_vc[s] = VC_INDEX_W'(i);
          head_vc_ok[s] = 1'b1;
        end
      end
      poison_tail[s]   = src_active[s] && (src_abort[s] || abort_held[s]);
      send_vc_index[s] = src_active[s] ? bound_vc[s] : head_vc[s];
      if (src_active[s]) begin
        eligible[s] = (poison_tail[s] || src_valid[s]) && bound_ready[s];
      end else begin
        eligible[s] = src_valid[s] && !src_abort[s] && is_head(src_kind[s]) && head_vc_ok[s];
      end
    end
  end

  lnc_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (eligible),
      .advance(send),
      .grant  (grant)
  );

  assign send = (grant != '0);

  // Select the granted source
  // The grant is one-hot, so each field is an OR of the granted source's.
  always_comb begin
    win_class = 1'b0;
    win_vc_index = '0;
    win_poison = 1'b0;
    win_kind = flit_kind_e'('0);
    win_data = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (grant[s]) begin
        win_class = win_class | SOURCE_CLASS[s];
        win_vc_index = win_vc_index | send_vc_index[s];
        win_poison = win_poison | poison_tail[s];
        win_kind = flit_kind_e'(win_kind | src_kind[s]);
        win_data = win_data | src_data[s];
      end
    end
  end

  assign src_take = grant & ~poison_tail;

  // Drive the local input register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject.valid <= 1'b0;
      inject.sb <= '0;
      inject.data <= '0;
    end else begin
      inject.valid <= send;
      if (send) begin
        inject.sb.vc <= normal_vc(win_class, int'(win_vc_index), NUM_VC, NUM_RVC);
        inject.sb.poison <= win_poison;
        inject.sb.kind <= win_poison ? FLIT_TAIL : win_kind;
        inject.data <= win_poison ? '0 : win_data;
      end
    end
  end

  // Keep an abort until its poisoned tail is sent
  // The abort level can fall again before the bound VC has a credit, and the
  // source's next flit, a new head, would then continue the cut packet.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_held <= '0;
    end else begin
      abort_held <= poison_tail & ~grant;
    end
  end

  // Bind a VC from head to tail
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      src_active <= '0;
      for (int s = 0; s < SOURCES; s++) begin
        bound_vc[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        if (grant[s]) begin
          if (poison_tail[s] || is_tail(src_kind[s])) begin
            src_active[s] <= 1'b0;
          end else begin
            src_active[s] <= 1'b1;
            bound_vc[s]   <= send_vc_index[s];
          end
        end
      end
    end
  end

  // Count credits of the router's local input VCs
  always_comb begin
    credit_back = '0;
    for (int v = 0; v < VCS; v++) begin
      if (((inject_credit.msg.op == CREDIT_RETURN) || (inject_credit.msg.op == CREDIT_GROW)) &&
          (inject_credit.msg.vc == normal_vc(
              1'(v / NUM_VC), v % NUM_VC, NUM_VC, NUM_RVC
          ))) begin
        credit_back[v] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      sent_vc[v] = send && (flat_vc(win_class, win_vc_index) == v);
    end
  end

  // Count up and down ahead of the send decision
  // The arbiter's grant arrives late, so it only selects between counts
  // formed from the registered value.
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      credit_up[v]   = credit[v] + CREDIT_W'(1);
      credit_down[v] = credit[v] - CREDIT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int v = 0; v < VCS; v++) begin
        credit[v] <= CREDIT_W'(VC_DEPTH);
      end
    end else begin
      for (int v = 0; v < VCS; v++) begin
        if (credit_back[v] && !sent_vc[v]) begin
          credit[v] <= credit_up[v];
        end else if (sent_vc[v] && !credit_back[v]) begin
          credit[v] <= credit_down[v];
        end
      end
    end
  end

endmodule
