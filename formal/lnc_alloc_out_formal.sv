// Allocator output stage proof harness

module lnc_alloc_out_formal
  import lnc_pkg::*;
#(
    parameter int unsigned NUM_VC = 2,
    parameter int unsigned NUM_RVC = 1,
    localparam int unsigned NVC = NUM_CLASSES * (NUM_VC + NUM_RVC),
    localparam int unsigned GROUPS = 4,
    localparam int unsigned PRIO_W = 2
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic [      NVC-1:0]                         vc_free,
    input logic [      NVC-1:0]                         credit_ok,
    input logic                                         port_ready,
    input logic                                         probe_send,
    input logic                                         port_dead,
    input logic [NUM_PORTS-1:0][GROUPS-1:0]             va_req,
    input logic [NUM_PORTS-1:0][GROUPS-1:0][PRIO_W-1:0] va_prio,
    input logic [NUM_PORTS-1:0]                         sa_req,
    input logic [NUM_PORTS-1:0][PRIO_W-1:0]             sa_prio,
    input logic [NUM_PORTS-1:0]                         sa_spec,
    input logic [NUM_PORTS-1:0]                         sa_tail,
    input logic [NUM_PORTS-1:0][  VC_W-1:0]             sa_vc,
    input logic [NUM_PORTS-1:0][GROUPS-1:0]             same_winner,
    input logic                                         nonspec_any
);

  lnc_ovc_if #(.NVC(NVC)) ovc ();

  logic started;
  logic [NUM_PORTS-1:0][NVC-1:0] sa_vc_hot;
  logic [GROUPS-1:0] cand_valid;
  logic [GROUPS-1:0] cand_credit;
  logic [GROUPS-1:0][VC_W-1:0] cand_vc;
  logic [GROUPS-1:0][NVC-1:0] cand_hot;
  logic [NUM_PORTS-1:0][GROUPS-1:0] va_grant;
  logic [NUM_PORTS*GROUPS-1:0] va_grant_flat;
  logic [NUM_PORTS-1:0] st_grant;
  logic [NVC-1:0] va_vc_hot;
  logic [NVC-1:0] st_vc_hot;

  // Start from reset
  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Drive the output unit state
  assign ovc.vc_free = vc_free;
  assign ovc.credit_ok = credit_ok;
  assign ovc.port_ready = port_ready;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_port
    assign sa_vc_hot[i] = NVC'(1) << sa_vc[i];

    // Request only groups with a free VC, as the input stage does
    always_comb begin
      assume (sa_vc[i] < VC_W'(NVC));
      assume ((va_req[i] & ~cand_valid) == '0);
    end
  end

  lnc_alloc_out #(
      .NUM_VC (NUM_VC),
      .NUM_RVC(NUM_RVC)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .ovc        (ovc),
      .probe_send (probe_send),
      .port_dead  (port_dead),
      .cand_valid (cand_valid),
      .cand_credit(cand_credit),
      .cand_vc    (cand_vc),
      .cand_hot   (cand_hot),
      .va_req     (va_req),
      .va_prio    (va_prio),
      .va_grant   (va_grant),
      .sa_req     (sa_req),
      .sa_prio    (sa_prio),
      .sa_spec    (sa_spec),
      .sa_tail    (sa_tail),
      .sa_vc      (sa_vc),
      .sa_vc_hot  (sa_vc_hot),
      .same_winner(same_winner),
      .nonspec_any(nonspec_any),
      .st_grant   (st_grant),
      .va_vc_hot  (va_vc_hot),
      .st_vc_hot  (st_vc_hot)
  );

  assign va_grant_flat = va_grant;

  // Grants
  always_comb begin
    if (started && rst_n) begin
      a_va_one_hot : assert ((va_grant_flat & (va_grant_flat - 1'b1)) == '0);
      a_va_requested : assert ((va_grant_flat & ~va_req) == '0);
      a_va_vc_one_hot : assert ((va_vc_hot & (va_vc_hot - 1'b1)) == '0);
      a_va_vc_free : assert (!ovc.va_valid || vc_free[ovc.va_vc]);
      a_st_one_hot : assert ((st_grant & (st_grant - 1'b1)) == '0);
      a_st_requested : assert ((st_grant & ~sa_req) == '0);
      a_st_vc_one_hot : assert ((st_vc_hot & (st_vc_hot - 1'b1)) == '0);
      a_st_vc_hot : assert (st_vc_hot == (ovc.st_valid ? (NVC'(1) << ovc.st_vc) : '0));
    end
  end

endmodule
