// Pipeline tests of the probe unit

// Cycle of the latest ACK on every mesh port and VC
int ack_cycle[4][NVC];

for (genvar m = 0; m < 4; m++) begin : g_ack_cycle
  always @(posedge clk) begin
    if (rst_n && tx_circ[m].msg.op == CIRC_ACK) ack_cycle[m][tx_circ[m].msg.vc] = cycle;
  end
end

// Many circuits end at once and their input records take new probes
// Every input recovery VC carries a circuit across the router, and the tails
// and credits of all 24 pass within six cycles. Every input record then has a
// release step waiting and every output entry a release of its own, and the
// upstream routers send new probes on all 24 records. Each probe must be taken
// within the bound of the arrival, which one round robin with a separate drain
// step misses. Three of the new probes end here, so their records bind the VC
// to the local output in the step that ends the drain.
task automatic test_probe_arrival_first();
  localparam int CIRCUITS = 24;
  localparam int ACK_DELAY = 2;
  int in_mesh[CIRCUITS];
  logic [VC_W-1:0] in_vc[CIRCUITS];
  int out_mesh[CIRCUITS];
  logic [VC_W-1:0] out_vc[CIRCUITS];
  coord_t dst[CIRCUITS];
  coord_t src[CIRCUITS];
  int arrival_cycle[CIRCUITS];
  logic mclass[CIRCUITS];
  int longest;
  int limit;
  logic [VC_W-1:0] rvc[6];
  reset_dut(0);
  rvc = '{R0, R1, R2, R1_0, R1_0 + 4'd1, R1_0 + 4'd2};

  // Route one circuit per input recovery VC across the router
  for (int c = 0; c < CIRCUITS; c++) begin
    in_mesh[c] = c % 4;
    in_vc[c] = rvc[c/4];
    mclass[c] = c >= CIRCUITS / 2;
    out_mesh[c] = (in_mesh[c] + 2) % 4;
    out_vc[c] = '0;
    case (in_mesh[c])
      MN: begin
        src[c] = at(1, 0);
        dst[c] = at(1, 3);
      end
      ME: begin
        src[c] = at(2, 1);
        dst[c] = at(0, 1);
      end
      MS: begin
        src[c] = at(1, 2);
        dst[c] = at(1, 0);
      end
      default: begin
        src[c] = at(0, 1);
        dst[c] = at(3, 1);
      end
    endcase
  end

  $display("step: %0d probes enter, four a cycle", CIRCUITS);
  for (int c = 0; c < CIRCUITS; c += 4) begin
    for (int i = c; i < c + 4; i++) begin
      head_t h;
      h = probe_head(src[i], dst[i], 8'd20, 4'd6, 3'd0, 1'b0, 6'(i + 1), 4'd2);
      h.mclass = mclass[i];
      offer_probe(in_mesh[i], in_vc[i], h);
    end
    tick();
  end
  arrive_valid = '0;
  tick(60);

  // Match every probe sent to its circuit by the launch tag
  for (int m = 0; m < 4; m++) begin
    while (probe_seen[m].size() != 0) begin
      probe_t p;
      int c;
      p = probe_seen[m].pop_front();
      c = int'(launch_of(p.head).switch_context) - 1;
      if (c < 0 || c >= CIRCUITS || out_mesh[c] != m) begin
        fail($sformatf("probe with tag %0d on port %0d", c + 1, m));
      end else begin
        out_vc[c] = p.vc;
      end
    end
  end
  for (int c = 0; c < CIRCUITS; c++) begin
    if (out_vc[c] == '0) fail($sformatf("circuit %0d sent no probe", c));
  end

  $display("step: every hop commits and completes");
  for (int k = 0; k < CIRCUITS / 4; k++) begin
    for (int m = 0; m < 4; m++) begin
      offer_msg(out_mesh[k*4+m], msg_in(out_mesh[k*4+m], CIRC_ACK, out_vc[k*4+m]));
    end
    tick();
    for (int m = 0; m < 4; m++) begin
      offer_msg(out_mesh[k*4+m], msg_in(out_mesh[k*4+m], CIRC_COMPLETE, out_vc[k*4+m]));
    end
    tick();
  end
  rx_msg = '0;
  tick(60);
  for (int m = 0; m < 4; m++) tx_seen[m].delete();
  bind_seen.delete();

  $display("step: the tails of all circuits leave within six cycles");
  for (int k = 0; k < CIRCUITS / 4; k++) begin
    for (int m = 0; m < 4; m++) begin
      int c;
      c = k * 4 + m;
      front_valid[in_mesh[c]+1][in_vc[c]] = 1'b1;
      front_kind[in_mesh[c]+1][in_vc[c]] = FLIT_SINGLE;
      read_valid[in_mesh[c]+1] = 1'b1;
      read_vc[in_mesh[c]+1] = in_vc[c];
      st_valid[out_mesh[c]+1] = 1'b1;
      st_vc[out_mesh[c]+1] = out_vc[c];
      st_tail[out_mesh[c]+1] = 1'b1;
    end
    tick();
    for (int m = 0; m < 4; m++) begin
      int c;
      c = k * 4 + m;
      front_valid[in_mesh[c]+1][in_vc[c]] = 1'b0;
      credit_full[out_mesh[c]+1][out_vc[c]] = 1'b0;
    end
    read_valid = '0;
    st_valid = '0;
    st_tail = '0;
  end
  tick(2);
  credit_full = '1;

  $display("step: new probes reach every record while the releases wait");
  for (int c = 0; c < CIRCUITS; c += 4) begin
    for (int i = c; i < c + 4; i++) begin
      head_t h;
      h = probe_head(src[i], i < 3 ? tile : dst[i], 8'd20, 4'd6, 3'd0, 1'b0, 6'(CIRCUITS + i + 1),
                     4'd2);
      h.mclass = mclass[i];
      offer_probe(in_mesh[i], in_vc[i], h);
      arrival_cycle[i] = cycle;
      ack_cycle[in_mesh[i]][in_vc[i]] = 0;
    end
    tick();
  end
  arrive_valid = '0;
  tick(200);

  // Every arrival is answered by the ACK(0) of its probe step
  limit = int'(lnc_probe_pkg::arrival_wait_max(NUM_MESH_PORTS * NUM_CLASSES * NUM_RVC * TAGS))
      + ACK_DELAY;
  longest = 0;
  for (int c = 0; c < CIRCUITS; c++) begin
    int waited;
    if (ack_cycle[in_mesh[c]][in_vc[c]] == 0) begin
      fail($sformatf("probe on port %0d VC %0d not taken", in_mesh[c], in_vc[c]));
    end else begin
      waited = ack_cycle[in_mesh[c]][in_vc[c]] - arrival_cycle[c];
      if (waited > longest) longest = waited;
    end
  end
  $display("  longest wait from arrival to ACK(0): %0d cycles, limit %0d", longest, limit);
  if (longest > limit) fail("a probe arrival waited longer than the bound");
  for (int m = 0; m < 4; m++) begin
    tx_seen[m].delete();
    probe_seen[m].delete();
  end
  bind_seen.delete();
endtask
