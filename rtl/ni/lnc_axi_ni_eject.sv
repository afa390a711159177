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
  localparam int ENTRIES = 1 << INDEX_W;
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

  logic [VCS-1:0] arrive;
  logic [INDEX_W-1:0] write_index[VCS];
  logic [INDEX_W-1:0] read_index[VCS];
  logic [SLOT_W-1:0] write_addr[VCS];
  logic [SLOT_W-1:0] read_addr[VCS];
  logic [COUNT_W-1:0] count[VCS];
  flit_kind_e kinds[VCS][ENTRIES];
  logic [VCS-1:0] front_tail;
  logic [VCS-1:0] nonempty;
  logic [CLASSES-1:0] active;
  logic [CLASSES-1:0][VCS-1:0] current;
  logic [CLASSES-1:0][VCS-1:0] request;
  logic [CLASSES-1:0][VCS-1:0] vc_grant;
  logic [CLASSES-1:0][VCS-1:0] chosen;
  logic [CLASSES-1:0] class_eligible;
  logic [CLASSES-1:0] class_grant;
  logic [QUEUE_COUNT_W-1:0] queue_count[CLASSES];
  logic [CLASSES-1:0] stage_valid;
  logic [CLASSES-1:0] queue_ready;
  logic read;
  logic [VCS-1:0] read_onehot;
  logic [VC_W-1:0] read_vc;
  logic [SLOT_W-1:0] read_slot;
  logic [SLOT_W-1:0] write_slot;
  logic read_tail;
  flit_kind_e read_kind;
  flit_kind_e stage_kind;
  logic [FLIT_W:0] ram_read;
  entry_t queue_in;
  entry_t queue_out[CLASSES];

  // Decode the arriving VC
  // A VC number beyond the last VC selects nothing, so no table is read past
  // its end.
  always_comb begin
    arrive = '0;
    write_slot = '0;
    for (int v = 0; v < VCS; v++) begin
      arrive[v] = eject.valid && (eject.sb.vc == VC_W'(v));
      if (eject.sb.vc == VC_W'(v)) begin
        write_slot = write_addr[v];
      end
    end
  end

  // Store arriving flits
  always_ff @(posedge clk) begin
    for (int v = 0; v < VCS; v++) begin
      if (arrive[v]) begin
        kinds[v][write_index[v]] <= eject.sb.kind;
      end
    end
  end

  lnc_ram_1r1w #(
      .WIDTH(FLIT_W + 1),
      .DEPTH(SLOTS)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (arrive != '0),
      .wr_addr(write_slot),
      .wr_data({eject.sb.poison, eject.data}),
      .rd_en  (read),
      .rd_addr(read_slot),
      .rd_data(ram_read)
  );

  // Find the front of every VC
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      nonempty[v]   = (count[v] != '0);
      front_tail[v] = is_tail(kinds[v][read_index[v]]);
    end
  end

  // Choose a VC per class, staying on one until its tail
  always_comb begin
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
        .advance(class_grant[c] && !active[c]),
        .grant  (vc_grant[c])
    );
  end

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      chosen[c] = active[c] ? current[c] : vc_grant[c];
      class_eligible[c] = queue_ready[c] &&
          (active[c] ? ((current[c] & nonempty) != '0) : (request[c] != '0));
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

  // Read the granted VC
  assign read = (class_grant != '0);

  always_comb begin
    read_onehot = '0;
    for (int c = 0; c < CLASSES; c++) begin
      if (class_grant[c]) begin
        read_onehot = chosen[c];
      end
    end
    read_vc   = '0;
    read_slot = '0;
    read_tail = 1'b0;
    for (int v = 0; v < VCS; v++) begin
      if (read_onehot[v]) begin
        read_vc   = VC_W'(v);
        read_slot = read_addr[v];
        read_tail = front_tail[v];
      end
    end
  end

  always_comb begin
    read_kind = FLIT_BODY;
    for (int v = 0; v < VCS; v++) begin
      if (read_onehot[v]) begin
        read_kind = kinds[v][read_index[v]];
      end
    end
  end

  // Move per-VC pointers and return credits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int v = 0; v < VCS; v++) begin
        write_index[v] <= '0;
        read_index[v] <= '0;
        write_addr[v] <= SLOT_W'(base_of(v));
        read_addr[v] <= SLOT_W'(base_of(v));
        count[v] <= '0;
      end
      active <= '0;
      current <= '0;
      eject_credit.msg <= '{op: CREDIT_NONE, vc: '0};
      stage_valid <= '0;
      stage_kind <= FLIT_BODY;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        if (arrive[v]) begin
          if (int'(write_index[v]) == depth_of(v) - 1) begin
            write_index[v] <= '0;
            write_addr[v]  <= SLOT_W'(base_of(v));
          end else begin
            write_index[v] <= write_index[v] + INDEX_W'(1);
            write_addr[v]  <= write_addr[v] + SLOT_W'(1);
          end
        end
        if (read_onehot[v]) begin
          if (int'(read_index[v]) == depth_of(v) - 1) begin
            read_index[v] <= '0;
            read_addr[v]  <= SLOT_W'(base_of(v));
          end else begin
            read_index[v] <= read_index[v] + INDEX_W'(1);
            read_addr[v]  <= read_addr[v] + SLOT_W'(1);
          end
        end
        count[v] <= count[v] + COUNT_W'(arrive[v]) - COUNT_W'(read_onehot[v]);
      end
      for (int c = 0; c < CLASSES; c++) begin
        if (class_grant[c]) begin
          active[c]  <= !read_tail;
          current[c] <= read_onehot;
        end
      end
      eject_credit.msg <= '{op: read ? CREDIT_RETURN : CREDIT_NONE, vc: read_vc};
      stage_valid <= class_grant;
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
