// Target write buffer with commit and rollback

module lnc_axi_ni_wbuf #(
    parameter  int DEPTH   = 512,
    localparam int WIDTH   = lnc_ni_pkg::DATA_W + lnc_ni_pkg::STRB_W,
    localparam int ADDR_W  = $clog2(DEPTH),
    localparam int BEATS_W = lnc_ni_pkg::BEAT_COUNT_W
) (
    input logic clk,
    input logic rst_n,

    // Packet side
    input  logic [BEATS_W-1:0] reserve_beats,
    output logic               reserve_ok,
    input  logic               wr_en,
    input  logic [  WIDTH-1:0] wr_data,
    input  logic               commit,
    input  logic               rollback,

    // Issue side
    input  logic               issue,
    input  logic [BEATS_W-1:0] issue_beats,
    input  logic               drop_unissued,
    input  logic               rd_en,
    output logic [  WIDTH-1:0] rd_data
);

  localparam int PTR_W = ADDR_W + 1;

  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] commit_ptr;
  logic [PTR_W-1:0] issue_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] issue_next;

  // Check space for a whole packet
  assign reserve_ok = (PTR_W'(write_ptr - read_ptr) + PTR_W'(reserve_beats)) <= PTR_W'(DEPTH);
  assign issue_next = issue_ptr + (issue ? PTR_W'(issue_beats) : '0);

  // Move pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      commit_ptr <= '0;
      issue_ptr  <= '0;
      read_ptr   <= '0;
    end else begin
      issue_ptr <= issue_next;
      if (drop_unissued) begin
        write_ptr  <= issue_next;
        commit_ptr <= issue_next;
      end else if (rollback) begin
        write_ptr <= commit_ptr;
      end else begin
        if (wr_en) begin
          write_ptr <= write_ptr + PTR_W'(1);
        end
        if (commit) begin
          commit_ptr <= write_ptr + PTR_W'(wr_en);
        end
      end
      if (rd_en) begin
        read_ptr <= read_ptr + PTR_W'(1);
      end
    end
  end

  // Beat storage
  lnc_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en && !drop_unissued),
      .wr_addr(write_ptr[ADDR_W-1:0]),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(read_ptr[ADDR_W-1:0]),
      .rd_data(rd_data)
  );

endmodule
