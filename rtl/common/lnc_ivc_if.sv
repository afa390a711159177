// Input VC state toward allocation

interface lnc_ivc_if #(
    parameter int unsigned NVC = 10
);
  import lnc_pkg::*;

  // Front flit of every input VC, registered in stage 1
  logic       [ NVC-1:0]      front_valid;
  flit_kind_e [ NVC-1:0]      front_kind;
  port_e      [ NVC-1:0]      front_port;
  logic       [ NVC-1:0][1:0] front_prio;
  logic       [ NVC-1:0]      front_switch;

  // Read grant in stage 2; the slot is read for stage 3
  logic                       read_valid;
  logic       [VC_W-1:0]      read_vc;

  // Reads kept until their output link has taken the flit
  logic       [ NVC-1:0]      read_keep;
  logic       [ NVC-1:0]      keep_settle;
  logic       [ NVC-1:0]      keep_recall;

  modport input_unit(
      output front_valid,
      output front_kind,
      output front_port,
      output front_prio,
      output front_switch,
      input read_valid,
      input read_vc
  );

  modport allocator(
      input front_valid,
      input front_kind,
      input front_port,
      input front_prio,
      input front_switch,
      output read_valid,
      output read_vc,
      output read_keep,
      output keep_settle,
      output keep_recall
  );

  modport mon(
      input front_valid,
      input front_kind,
      input front_port,
      input front_prio,
      input front_switch,
      input read_valid,
      input read_vc,
      input read_keep,
      input keep_settle,
      input keep_recall
  );
endinterface
