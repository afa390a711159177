// Mesh-side ejection buffers

module lnc_axi_ni_eject #(
    parameter int FLIT_W = 256,
    parameter int NUM_VC = 2,
    parameter int NUM_RVC = 3,
    parameter int VC_DEPTH = 8,
    parameter int RVC_DEPTH = 4,
    localparam int CLASSES = lnc_pkg::NUM_CLASSES
) (
    input logic clk,
    input logic rst_n,

    // Router local output
    lnc_flit_if.rx   eject,
    lnc_credit_if.tx eject_credit,

    // One packet stream per class
    output logic                [CLASSES-1:0]             out_valid,
    input  logic                [CLASSES-1:0]             out_ready,
    output lnc_pkg::flit_kind_e [CLASSES-1:0]             out_kind,
    output logic                [CLASSES-1:0]             out_poison,
    output logic                [CLASSES-1:0][FLIT_W-1:0] out_data
);

  import lnc_pkg::*;
  import lnc_ni_pkg::*;

  localparam int VCS_PER_CLASS = NUM_VC + NUM_RVC;
  localparam int VCS = CLASSES * VCS_PER_CLASS;
  localparam int SLOTS = CLASSES * (NUM_VC * VC_DEPTH + NUM_RVC * RVC_DEPTH);
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int INDEX_W = $clog2(DEPTH_MAX);
  localparam int COUNT_W = $clog2(DEPTH_MAX + 1);
  localparam int QUEUE_DEPTH = 3;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    flit_kind_e        kind;
    logic              poison;
    logic [FLIT_W-1:0] data;
  } entry_t;

  // Region of each VC in the buffer
  function automatic int unsigned depth_of(int unsigned vc);
    return vc_depth(VC_W'(vc), NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH);
  endfunction

  function automatic int unsigned base_of(int unsigned vc);
    int unsigned base;
    base = 0;
    for (int unsigned v = 0; v < vc; v++) begin
      base += depth_of(v);
    end
    return base;
  endfunction

  logic [INDEX_W-1:0] write_index[VCS];
  logic [INDEX_W-1:0] read_index[VCS];
  logic [COUNT_W-1:0] count[VCS];
  flit_kind_e kinds[SLOTS];
  logic [VCS-1:0] nonempty;
  logic [CLASSES-1:0] active;
  logic [VC_W-1:0] current[CLASSES];
  logic [CLASSES-1:0][VCS-1:0] request;
  logic [CLASSES-1:0][VCS-1:0] vc_grant;
  logic [CLASSES-1:0] class_eligible;
  logic [CLASSES-1:0] class_grant;
  logic [QUEUE_COUNT_W-1:0] queue_count[CLASSES];
  logic [CLASSES-1:0] stage_valid;
  logic [CLASSES-1:0] queue_ready;
  logic [VC_W-1:0] chosen_vc[CLASSES];
  logic read;
  int unsigned read_class;
  logic [VC_W-1:0] read_vc;
  logic [SLOT_W-1:0] read_slot;
  logic [SLOT_W-1:0] write_slot;
  flit_kind_e read_kind;
  flit_kind_e stage_kind;
  logic [FLIT_W:0] ram_read;
  entry_t queue_in;
  entry_t queue_out[CLASSES];

  // Store arriving flits
  assign write_slot = SLOT_W'(base_of(int'(eject.sb.vc)) + int'(write_index[eject.sb.vc]));

  always_ff @(posedge clk) begin
    if (eject.valid) begin
      kinds[write_slot] <= eject.sb.kind;
    end
  end

  lnc_ram_1r1w #(
      .WIDTH(FLIT_W + 1),
      .DEPTH(SLOTS)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (eject.valid),
      .wr_addr(write_slot),
      .wr_data({eject.sb.poison, eject.data}),
      .rd_en  (read),
      .rd_addr(read_slot),
      .rd_data(ram_read)
  );

  // Choose a VC per class, staying on one until its tail
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      nonempty[v] = (count[v] != '0);
    end
    for (int c = 0; c < CLASSES; c++) begin
      request[c] = '0;
      for (int v = c * VCS_PER_CLASS; v < (c + 1) * VCS_PER_CLASS; v++) begin
        request[c][v] = nonempty[v] && !active[c];
      end
      queue_ready[c] = (queue_count[c] + QUEUE_COUNT_W'(stage_valid[c]) <
                        QUEUE_COUNT_W'(QUEUE_DEPTH));
    end
  end

  for (genvar c = 0; c < CLASSES; c++) begin : g_class_arb
    lnc_rr_arb #(
        .N(VCS)
    ) u_vc_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (request[c]),
        .advance(read && (read_class == c) && !active[c]),
        .grant  (vc_grant[c])
    );
  end

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      chosen_vc[c] = current[c];
      if (!active[c]) begin
        for (int v = 0; v < VCS; v++) begin
          if (vc_grant[c][v]) begin
            chosen_vc[c] = VC_W'(v);
          end
        end
      end
      class_eligible[c] = queue_ready[c] && (active[c] ? nonempty[current[c]] : (request[c] != '0));
    end
  end

  // Alternate between classes
  lnc_rr_arb #(
      .N(CLASSES)
  ) u_class_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (class_eligible),
      .advance(read),
      .grant  (class_grant)
  );

  assign read = (class_grant != '0);
  assign read_class = class_grant[1] ? 1 : 0;
  assign read_vc = chosen_vc[read_class];
  assign read_slot = SLOT_W'(base_of(int'(read_vc)) + int'(read_index[read_vc]));
  assign read_kind = kinds[read_slot];

  // Move per-VC pointers and return credits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int v = 0; v < VCS; v++) begin
        write_index[v] <= '0;
        read_index[v] <= '0;
        count[v] <= '0;
      end
      active <= '0;
      for (int c = 0; c < CLASSES; c++) begin
        current[c] <= '0;
      end
      eject_credit.msg <= '{op: CREDIT_NONE, vc: '0};
      stage_valid <= '0;
      stage_kind <= FLIT_BODY;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        if (eject.valid && (int'(eject.sb.vc) == v)) begin
          write_index[v] <= (int'(write_index[v]) == depth_of(v) - 1) ? '0 :
              write_index[v] + INDEX_W'(1);
        end
        if (read && (int'(read_vc) == v)) begin
          read_index[v] <= (int'(read_index[v]) == depth_of(v) - 1) ? '0 :
              read_index[v] + INDEX_W'(1);
        end
        count[v] <= count[v] + COUNT_W'(eject.valid && (int'(eject.sb.vc) == v)) -
            COUNT_W'(read && (int'(read_vc) == v));
      end
      if (read) begin
        active[read_class]  <= !is_tail(read_kind);
        current[read_class] <= read_vc;
      end
      eject_credit.msg <= '{op: read ? CREDIT_RETURN : CREDIT_NONE, vc: read ? read_vc : '0};
      stage_valid <= '0;
      stage_valid[read_class] <= read;
      stage_kind <= read_kind;
    end
  end

  // Queue flits per class
  assign queue_in = '{kind: stage_kind, poison: ram_read[FLIT_W], data: ram_read[FLIT_W-1:0]};

  for (genvar c = 0; c < CLASSES; c++) begin : g_queue
    lnc_axi_ni_fifo #(
        .WIDTH($bits(entry_t)),
        .RESERVED(1'b1),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (stage_valid[c]),
        .in_ready (),
        .in_data  (queue_in),
        .out_valid(out_valid[c]),
        .out_ready(out_ready[c]),
        .out_data (queue_out[c]),
        .count    (queue_count[c])
    );

    assign out_kind[c]   = queue_out[c].kind;
    assign out_poison[c] = queue_out[c].poison;
    assign out_data[c]   = queue_out[c].data;
  end

endmodule
