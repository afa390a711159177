// Stream top testbench port agents

package tb_top_axis_agent_pkg;
  import tb_top_axis_pkg::*;

  typedef virtual tb_top_axis_tile_if tile_vif_t;

  // Stream master on one send port
  class stream_source;
    int               tile;
    tile_vif_t        vif;
    stream_scoreboard scoreboard;

    // Traffic shape
    int unsigned      gap_percent                       = 20;
    int unsigned      interleave_percent                = 0;
    bit               pause;

    stream_msg        pending           [CHANNELS] [$];
    stream_msg        current           [CHANNELS];
    int               beat              [CHANNELS];
    int               presenting                        = -1;
    int               open_channel                      = -1;
    bit               in_reset                          = 1;
    longint unsigned  beats_taken;
    longint           last_taken                        = -1;

    // Holds of one watched channel and the waits they cause on the others
    int               watch_channel                     = -1;
    longint           last_sample                       = -1;
    longint           hold_start                        = -1;
    longint           longest_hold;
    longint           longest_hold_at                   = -1;
    longint           watched_held;
    longint           watch_from                        = -1;
    longint           watch_first                       = -1;
    longint           watch_last                        = -1;

    function new(int tile, tile_vif_t vif, stream_scoreboard scoreboard);
      this.tile = tile;
      this.vif = vif;
      this.scoreboard = scoreboard;
    endfunction

    // Count the cycle that ends as a wait for every message held up
    // A message of another channel waits behind the watched channel while a
    // beat of that channel is offered and not taken.
    function void count_hold(longint step);
      bit held_now = presenting >= 0 && vif.s_tvalid === 1'b1 && vif.s_tready !== 1'b1;
      if (held_now) current[presenting].held += step;
      if (!held_now || presenting != watch_channel) begin
        hold_start = -1;
        return;
      end
      watched_held += step;
      if (hold_start < 0) hold_start = tb_clock::mesh_cycle - step;
      if (watch_from >= 0 && hold_start >= watch_from) begin
        if (watch_first < 0) watch_first = hold_start;
        watch_last = tb_clock::mesh_cycle;
      end
      if (tb_clock::mesh_cycle - hold_start > longest_hold) begin
        longest_hold = tb_clock::mesh_cycle - hold_start;
        longest_hold_at = hold_start;
      end
      for (int c = 0; c < CHANNELS; c++) begin
        if (c == watch_channel) continue;
        if (current[c] != null) current[c].held_behind += step;
        for (int i = 0; i < pending[c].size(); i++) pending[c][i].held_behind += step;
      end
    endfunction

    function void queue(stream_msg message);
      pending[message.channel].push_back(message);
    endfunction

    // Messages not yet fully taken
    function int waiting();
      int count = 0;
      for (int c = 0; c < CHANNELS; c++) count += pending[c].size() + (current[c] != null);
      return count;
    endfunction

    function bit channel_waiting(int channel);
      return pending[channel].size() != 0 || current[channel] != null;
    endfunction

    // Drop the messages cut by a tile reset and keep the others for later
    function void enter_reset();
      in_reset = 1;
      presenting = -1;
      open_channel = -1;
      for (int c = 0; c < CHANNELS; c++) begin
        if (current[c] == null) continue;
        if (beat[c] != 0) begin
          current[c].abandoned = 1;
          $display("[%0d] tile %0d: reset cuts %s after %0d beats", tb_clock::mesh_cycle, tile,
                   current[c].describe(), beat[c]);
        end else begin
          pending[c].push_front(current[c]);
        end
        current[c] = null;
        beat[c] = 0;
      end
    endfunction

    // Take the handshake of the cycle that ends
    function void sample ();
      stream_msg message;
      longint step = last_sample < 0 ? 0 : tb_clock::mesh_cycle - last_sample;
      last_sample = tb_clock::mesh_cycle;
      if (!vif.rst_n) begin
        if (!in_reset) enter_reset();
        hold_start = -1;
        return;
      end
      in_reset = 0;
      count_hold(step);
      if (!(vif.s_tvalid && vif.s_tready)) return;
      message = current[presenting];
      if (beat[presenting] == 0) scoreboard.started(message);
      scoreboard.beat_accepted(message);
      beats_taken++;
      last_taken = tb_clock::mesh_cycle;
      beat[presenting]++;
      if (beat[presenting] == message.length()) begin
        current[presenting] = null;
        beat[presenting] = 0;
        open_channel = -1;
      end else begin
        open_channel = presenting;
      end
      presenting = -1;
    endfunction

    // Pick the next beat, or a gap
    function void drive();
      int choices[$];
      int channel;
      stream_msg message;
      if (in_reset || !vif.rst_n) begin
        vif.s_tvalid = 1'b0;
        return;
      end
      if (presenting >= 0) return;
      if (pause || chance(gap_percent)) begin
        vif.s_tvalid = 1'b0;
        return;
      end
      if (open_channel >= 0 && !chance(interleave_percent)) begin
        channel = open_channel;
      end else begin
        for (int c = 0; c < CHANNELS; c++) if (channel_waiting(c)) choices.push_back(c);
        if (choices.size() == 0) begin
          vif.s_tvalid = 1'b0;
          return;
        end
        channel = choices[$urandom_range(0, choices.size()-1)];
      end
      if (current[channel] == null) begin
        current[channel] = pending[channel].pop_front();
        beat[channel] = 0;
      end
      message = current[channel];
      vif.s_tdata = message.data[beat[channel]];
      vif.s_tkeep = message.keep[beat[channel]];
      vif.s_tlast = beat[channel] == message.length() - 1;
      vif.s_tdest = tile_field(message.target);
      vif.s_tid = 4'(message.channel);
      vif.s_tvalid = 1'b1;
      presenting = channel;
    endfunction

    task automatic run();
      vif.s_tvalid = 1'b0;
      vif.s_tdata = '0;
      vif.s_tkeep = '0;
      vif.s_tlast = 1'b0;
      vif.s_tdest = '0;
      vif.s_tid = '0;
      forever begin
        @(posedge vif.clk);
        sample ();
        @(negedge vif.clk);
        drive();
      end
    endtask
  endclass

  // Stream slave on one receive port
  class stream_sink;
    int               tile;
    tile_vif_t        vif;
    stream_scoreboard scoreboard;

    int unsigned      ready_percent = 70;
    bit               stall;
    bit               in_reset      = 1;
    longint unsigned  beats_taken;
    longint           first_taken   = -1;
    longint           last_taken    = -1;

    function new(int tile, tile_vif_t vif, stream_scoreboard scoreboard);
      this.tile = tile;
      this.vif = vif;
      this.scoreboard = scoreboard;
    endfunction

    function void sample ();
      if (!vif.rst_n) begin
        if (!in_reset) scoreboard.void_open(tile);
        in_reset = 1;
        return;
      end
      in_reset = 0;
      if (!(vif.m_tvalid === 1'b1 && vif.m_tready)) return;
      beats_taken++;
      if (first_taken < 0) first_taken = tb_clock::mesh_cycle;
      last_taken = tb_clock::mesh_cycle;
      scoreboard.delivered(tile, vif.m_tid, vif.m_tdest, vif.m_tdata, vif.m_tkeep, vif.m_tlast,
                           vif.m_tuser);
    endfunction

    function void drive();
      vif.m_tready = vif.rst_n && !stall && chance(ready_percent);
    endfunction

    task automatic run();
      vif.m_tready = 1'b0;
      forever begin
        @(posedge vif.clk);
        sample ();
        @(negedge vif.clk);
        drive();
      end
    endtask
  endclass

  `include "tb_apb_master.svh"

endpackage
