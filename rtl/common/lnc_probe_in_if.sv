// Circuit control of one input port

interface lnc_probe_in_if #(
    parameter int unsigned NVC = 10
);
  import lnc_pkg::*;

  // Probe flit taken out of stage 1; it is never written to the pool
  logic arrive_valid;
  logic [VC_W-1:0] arrive_vc;
  head_t arrive_head;

  // Front of every VC that must switch to circuit mode
  logic [NVC-1:0] switch_front;

  // Read of a switching head that neither pops nor frees its slot
  logic peek_valid;
  logic [VC_W-1:0] peek_vc;
  logic peek_grant;
  logic peek_head_valid;
  logic peek_poison;
  head_t peek_head;

  // Route of an input VC onto its circuit, loaded once per packet
  logic [NVC-1:0] bind_load;
  port_e [NVC-1:0] bind_port;
  logic [NVC-1:0][VC_W-1:0] bind_vc;

  // Copies kept at the switch router until COMPLETE
  logic [NVC-1:0] hold;
  logic [NVC-1:0] release_held;
  logic [NVC-1:0] rewind;
  logic [NVC-1:0] held_none;

  // Flits read and dropped: one packet, or every flit while discard is set
  logic [NVC-1:0] sink_packet;
  logic [NVC-1:0] discard;

  // Error notice sent in place of a dropped class 0 head
  logic notice_valid;
  logic [VC_W-1:0] notice_vc;
  port_e notice_port;
  head_t notice_head;
  logic notice_sent;

  modport probe(
      input arrive_valid,
      input arrive_vc,
      input arrive_head,
      input switch_front,
      output peek_valid,
      output peek_vc,
      input peek_grant,
      input peek_head_valid,
      input peek_poison,
      input peek_head,
      output bind_load,
      output bind_port,
      output bind_vc,
      output hold,
      output release_held,
      output rewind,
      input held_none,
      output sink_packet,
      output discard,
      output notice_valid,
      output notice_vc,
      output notice_port,
      output notice_head,
      input notice_sent
  );

  modport route(output arrive_valid, output arrive_vc, output arrive_head);

  modport input_unit(
      input peek_grant,
      input peek_vc,
      input hold,
      input release_held,
      input rewind,
      output held_none
  );

  modport allocator(
      output switch_front,
      input peek_valid,
      input peek_vc,
      output peek_grant,
      input bind_load,
      input bind_port,
      input bind_vc,
      input rewind,
      input sink_packet,
      input discard,
      input notice_valid,
      input notice_vc,
      input notice_port,
      output notice_sent
  );

  modport read_tap(
      input peek_grant,
      output peek_head_valid,
      output peek_poison,
      output peek_head,
      input notice_valid,
      input notice_head,
      input notice_sent
  );

  modport mon(
      input arrive_valid,
      input arrive_vc,
      input arrive_head,
      input switch_front,
      input peek_valid,
      input peek_vc,
      input peek_grant,
      input peek_head_valid,
      input peek_poison,
      input peek_head,
      input bind_load,
      input bind_port,
      input bind_vc,
      input hold,
      input release_held,
      input rewind,
      input held_none,
      input sink_packet,
      input discard,
      input notice_valid,
      input notice_vc,
      input notice_port,
      input notice_head,
      input notice_sent
  );
endinterface
