// Link testbench

module tb_lnc_link;
  import lnc_pkg::*;
  import lnc_link_tb_pkg::*;

  localparam int unsigned FLIT_W = TB_FLIT_W;
  localparam int unsigned LINK_W = link_word_w(FLIT_W);
  localparam longint WATCHDOG_CYCLES = 100000;

  logic   clk = 1'b0;
  longint cycles = 0;

  always #5 clk = ~clk;

  // Stop a hung run
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog expired after %0d cycles", cycles);
    end
  end

  lnc_link_tb_if #(.FLIT_W(FLIT_W)) side_a (.clk(clk));
  lnc_link_tb_if #(.FLIT_W(FLIT_W)) side_b (.clk(clk));

  logic wire_ab_valid;
  logic [LINK_W-1:0] wire_ab_word;
  logic wire_ba_valid;
  logic [LINK_W-1:0] wire_ba_word;

  // Apply channel faults
  assign wire_ab_valid = side_a.wire_valid && !side_a.drop && !side_a.cut;
  assign wire_ab_word  = side_a.wire_word ^ side_a.flip_mask;
  assign wire_ba_valid = side_b.wire_valid && !side_b.drop && !side_b.cut;
  assign wire_ba_word  = side_b.wire_word ^ side_b.flip_mask;

  // Side A
  lnc_flit_if #(.FLIT_W(FLIT_W)) a_tx_flit ();
  lnc_flit_if #(.FLIT_W(FLIT_W)) a_rx_flit ();
  lnc_credit_if a_tx_credit ();
  lnc_credit_if a_tx_answer ();
  lnc_credit_if a_rx_credit ();
  lnc_circ_if a_tx_circ ();
  lnc_circ_if a_rx_circ ();
  lnc_link_ctl_if a_ctl ();

  assign a_tx_flit.valid = side_a.tx_flit_valid;
  assign a_tx_flit.sb = side_a.tx_flit_sb;
  assign a_tx_flit.data = side_a.tx_flit_data;
  assign a_tx_credit.msg = side_a.tx_credit_msg;
  assign a_tx_answer.msg = side_a.tx_answer_msg;
  assign a_tx_circ.msg = side_a.tx_circ_msg;
  assign side_a.tx_circ_ready = a_tx_circ.ready;
  assign side_a.rx_flit_valid = a_rx_flit.valid;
  assign side_a.rx_flit_sb = a_rx_flit.sb;
  assign side_a.rx_flit_data = a_rx_flit.data;
  assign side_a.rx_credit_msg = a_rx_credit.msg;
  assign side_a.rx_circ_msg = a_rx_circ.msg;
  assign a_rx_circ.ready = 1'b1;
  assign side_a.dead = a_ctl.dead;
  assign side_a.tx_ready = a_ctl.tx_ready;
  assign side_a.crc_error = a_ctl.crc_error;
  assign side_a.replay = a_ctl.replay;
  assign a_ctl.force_dead = side_a.force_dead;

  lnc_link #(
      .FLIT_W(FLIT_W)
  ) u_link_a (
      .clk      (clk),
      .rst_n    (side_a.rst_n),
      .cfg      (side_a.cfg),
      .tx_valid (side_a.wire_valid),
      .tx_word  (side_a.wire_word),
      .rx_valid (wire_ba_valid),
      .rx_word  (wire_ba_word),
      .tx_flit  (a_tx_flit),
      .tx_credit(a_tx_credit),
      .tx_answer(a_tx_answer),
      .tx_circ  (a_tx_circ),
      .rx_flit  (a_rx_flit),
      .rx_credit(a_rx_credit),
      .rx_circ  (a_rx_circ),
      .ctl      (a_ctl)
  );

  // Side B
  lnc_flit_if #(.FLIT_W(FLIT_W)) b_tx_flit ();
  lnc_flit_if #(.FLIT_W(FLIT_W)) b_rx_flit ();
  lnc_credit_if b_tx_credit ();
  lnc_credit_if b_tx_answer ();
  lnc_credit_if b_rx_credit ();
  lnc_circ_if b_tx_circ ();
  lnc_circ_if b_rx_circ ();
  lnc_link_ctl_if b_ctl ();

  assign b_tx_flit.valid = side_b.tx_flit_valid;
  assign b_tx_flit.sb = side_b.tx_flit_sb;
  assign b_tx_flit.data = side_b.tx_flit_data;
  assign b_tx_credit.msg = side_b.tx_credit_msg;
  assign b_tx_answer.msg = side_b.tx_answer_msg;
  assign b_tx_circ.msg = side_b.tx_circ_msg;
  assign side_b.tx_circ_ready = b_tx_circ.ready;
  assign side_b.rx_flit_valid = b_rx_flit.valid;
  assign side_b.rx_flit_sb = b_rx_flit.sb;
  assign side_b.rx_flit_data = b_rx_flit.data;
  assign side_b.rx_credit_msg = b_rx_credit.msg;
  assign side_b.rx_circ_msg = b_rx_circ.msg;
  assign b_rx_circ.ready = 1'b1;
  assign side_b.dead = b_ctl.dead;
  assign side_b.tx_ready = b_ctl.tx_ready;
  assign side_b.crc_error = b_ctl.crc_error;
  assign side_b.replay = b_ctl.replay;
  assign b_ctl.force_dead = side_b.force_dead;

  lnc_link #(
      .FLIT_W(FLIT_W)
  ) u_link_b (
      .clk      (clk),
      .rst_n    (side_b.rst_n),
      .cfg      (side_b.cfg),
      .tx_valid (side_b.wire_valid),
      .tx_word  (side_b.wire_word),
      .rx_valid (wire_ab_valid),
      .rx_word  (wire_ab_word),
      .tx_flit  (b_tx_flit),
      .tx_credit(b_tx_credit),
      .tx_answer(b_tx_answer),
      .tx_circ  (b_tx_circ),
      .rx_flit  (b_rx_flit),
      .rx_credit(b_rx_credit),
      .rx_circ  (b_rx_circ),
      .ctl      (b_ctl)
  );

  // Run the selected test
  initial begin
    link_env env;
    string   name;
    string   width_suffix;
    string   registered;
    if (!$value$plusargs("test=%s", name)) name = "random";
    if (name.len() > 5 && name.substr(0, 4) == "link_") begin
      registered = name;
      name = name.substr(5, name.len() - 1);
    end else begin
      registered = {"link_", name};
    end
    width_suffix = $sformatf("_w%0d", FLIT_W);
    if (name.len() > width_suffix.len() && name.substr(
            name.len() - width_suffix.len(), name.len() - 1
        ) == width_suffix) begin
      name = name.substr(0, name.len() - width_suffix.len() - 1);
    end
    $display("test %s, %0d-bit flits", name, FLIT_W);
    env = new(side_a, side_b);
    env.run(name);
    if (env.errors() != 0) begin
      $fatal(1, "FAIL %s: %0d errors", registered, env.errors());
    end
    $display("PASS %s", registered);
    $finish;
  end

endmodule
