// Stream top testbench messages, reference model and scoreboard

`ifndef TB_TOP_AXIS_MESH_X
`define TB_TOP_AXIS_MESH_X 4
`endif
`ifndef TB_TOP_AXIS_MESH_Y
`define TB_TOP_AXIS_MESH_Y 4
`endif
`ifndef TB_TOP_AXIS_FLIT_W
`define TB_TOP_AXIS_FLIT_W 256
`endif
`ifndef TB_TOP_AXIS_NUM_VC
`define TB_TOP_AXIS_NUM_VC 2
`endif
`ifndef TB_TOP_AXIS_VC_DEPTH
`define TB_TOP_AXIS_VC_DEPTH 8
`endif
`ifndef TB_TOP_AXIS_CHANNELS
`define TB_TOP_AXIS_CHANNELS 4
`endif
`ifndef TB_TOP_AXIS_CHANNEL_SEGMENTS
`define TB_TOP_AXIS_CHANNEL_SEGMENTS 4
`endif

package tb_top_axis_pkg;

  localparam int unsigned MESH_X = `TB_TOP_AXIS_MESH_X;
  localparam int unsigned MESH_Y = `TB_TOP_AXIS_MESH_Y;
  localparam int unsigned NT = MESH_X * MESH_Y;
  localparam int unsigned CHANNELS = `TB_TOP_AXIS_CHANNELS;
  localparam int unsigned SEGMENT_FLITS = 4;
  localparam int unsigned CHANNEL_SEGMENTS = `TB_TOP_AXIS_CHANNEL_SEGMENTS;
  localparam int unsigned FLIT_W = `TB_TOP_AXIS_FLIT_W;
  localparam int unsigned NORMAL_VCS = `TB_TOP_AXIS_NUM_VC;
  localparam int unsigned NORMAL_DEPTH = `TB_TOP_AXIS_VC_DEPTH;
  localparam int unsigned LINK_W = lnc_pkg::link_word_w(FLIT_W);

  // Registers
  localparam bit [11:0] REG_TILE_INFO = 12'h004;
  localparam bit [11:0] REG_ROUTE_CFG = 12'h010;
  localparam bit [11:0] REG_NI_TIMEOUT = 12'h020;
  localparam bit [11:0] REG_STREAM_CREDITS = 12'h034;
  localparam bit [11:0] REG_STREAM_TIMEOUT = 12'h038;
  localparam bit [11:0] REG_FAULT_MAP = 12'h040;
  localparam bit [11:0] REG_FAULT_SET = 12'h044;
  localparam bit [11:0] REG_CNT_LINK_DEATH = 12'h110;
  localparam bit [11:0] REG_CNT_DECERR = 12'h114;
  localparam bit [11:0] REG_CNT_SLVERR = 12'h118;
  localparam bit [11:0] REG_CNT_TIMEOUT = 12'h11C;
  localparam bit [11:0] REG_CNT_CLEAR = 12'h120;
  localparam bit [11:0] REG_INT_STATUS = 12'h140;
  localparam bit [11:0] REG_STREAM_STATUS = 12'h200;
  localparam bit [11:0] REG_STREAM_SENT = 12'h240;
  localparam bit [11:0] REG_STREAM_NOTICES = 12'h280;
  localparam bit [11:0] REG_STREAM_SKIPPED = 12'h2C0;
  localparam bit [11:0] REG_STREAM_DROPPED = 12'h300;

  // Mesh ports by mesh index
  localparam int unsigned NORTH = 0;
  localparam int unsigned EAST = 1;
  localparam int unsigned SOUTH = 2;
  localparam int unsigned WEST = 3;

  function automatic int tile_of(int x, int y);
    return y * MESH_X + x;
  endfunction

  function automatic int tile_x(int tile);
    return tile % MESH_X;
  endfunction

  function automatic int tile_y(int tile);
    return tile / MESH_X;
  endfunction

  function automatic bit [7:0] tile_field(int tile);
    return {4'(tile_y(tile)), 4'(tile_x(tile))};
  endfunction

  // Tile named by a {y, x} field, or -1 outside the mesh
  function automatic int field_tile(bit [7:0] field);
    if (field[3:0] >= MESH_X || field[7:4] >= MESH_Y) return -1;
    return tile_of(int'(field[3:0]), int'(field[7:4]));
  endfunction

  // Neighbor at a mesh index, or -1 at the edge
  function automatic int neighbor(int tile, int index);
    int x = tile_x(tile) + (index == EAST) - (index == WEST);
    int y = tile_y(tile) + (index == SOUTH) - (index == NORTH);
    if (x < 0 || y < 0 || x >= MESH_X || y >= MESH_Y) return -1;
    return tile_of(x, y);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // Shared cycle counts and failures
  class tb_clock;
    static longint mesh_cycle       = 0;
    static int     assertion_errors = 0;
    static int     seed             = 0;

    static function void assertion_failed(string text);
      assertion_errors++;
      $error("[%0d] %s", mesh_cycle, text);
    endfunction
  endclass

  // One message of one channel
  class stream_msg;
    static int unsigned        next_serial        = 0;

    int unsigned               serial;
    int                        source;
    int                        target;
    int                        channel;
    int unsigned               index;
    bit                 [63:0] data          [$];
    bit                 [ 7:0] keep          [$];

    // Send side
    int                        accepted;
    longint                    first_accept       = -1;
    longint                    last_accept        = -1;
    bit                        abandoned;

    // First beat that the sender must drop after a mesh reset, or -1
    int                        drop_from          = -1;

    // What the model allows
    bit                        may_lose;
    bit                        must_drop;

    // Waits at s_axis, in mesh cycles
    longint                    held               = 0;
    longint                    held_behind        = 0;

    // Receive side
    int                        position;
    bit                        skipped;
    bit                        done;
    bit                        lost;
    bit                        marked;
    longint                    first_delivery     = -1;
    longint                    done_at            = -1;
    bit                        end_added;

    function new(int source, int target, int channel, int unsigned index);
      this.serial  = next_serial++;
      this.source  = source;
      this.target  = target;
      this.channel = channel;
      this.index   = index;
    endfunction

    // Fill with random beats
    // Lengths span single beats up to many segments, and TKEEP is mostly full.
    function void fill(int unsigned length, int unsigned partial_keep_percent);
      data.delete();
      keep.delete();
      for (int k = 0; k < length; k++) begin
        data.push_back({$urandom(), $urandom()});
        if (chance(partial_keep_percent)) keep.push_back(8'($urandom()));
        else keep.push_back(8'hFF);
      end
    endfunction

    function int length();
      return data.size();
    endfunction

    // Check one received beat against beat k
    function bit fits(int k, logic [63:0] beat_data, logic [7:0] beat_keep, logic beat_last);
      if (k >= data.size()) return 0;
      if (beat_keep !== keep[k]) return 0;
      if (beat_last !== (k == data.size() - 1)) return 0;
      for (int b = 0; b < 8; b++) begin
        if (keep[k][b] && beat_data[8*b+:8] !== data[k][8*b+:8]) return 0;
      end
      return 1;
    endfunction

    function string describe();
      return $sformatf(
          "message %0d.%0d#%0d (tile %0d to %0d, %0d beats)",
          source,
          channel,
          index,
          source,
          target,
          data.size()
      );
    endfunction
  endclass

  // Reference model of every channel and its scoreboard
  // Messages wait per source, target and channel in send order. A received beat
  // must continue the oldest open message of its key. Where the model allows a
  // loss, the beat may instead skip ahead within that message or to a later one,
  // and the message that lost beats must end with TLAST and TUSER.
  class stream_scoreboard;
    stream_msg   expected          [NT] [NT][CHANNELS][$];
    stream_msg   all               [ $];
    int          errors;
    int unsigned error_limit                               = 30;

    // Counts
    int unsigned messages_accepted;
    int unsigned beats_accepted;
    int unsigned beats_delivered;
    int unsigned delivered_intact;
    int unsigned delivered_marked;
    int unsigned end_beats_added;
    int unsigned lost_whole;
    int unsigned voided;
    int unsigned marked_at         [NT];
    longint      last_delivery                             = -1;
    bit          unreachable       [NT];
    bit          cut_off           [NT];
    bit          open_end_allowed;
    int unsigned left_open;

    // Every message started while this is set may lose segments
    bit          lose_any;

    function void fail(string text);
      errors++;
      if (errors <= error_limit) $error("[%0d] %s", tb_clock::mesh_cycle, text);
    endfunction

    // A message whose first beat was taken by s_axis
    function void started(stream_msg message);
      messages_accepted++;
      message.first_accept = tb_clock::mesh_cycle;
      // A cut-off tile reaches no other tile, so its sender drops every
      // message to another tile as toward an unreachable one
      if (unreachable[message.target] || cut_off[message.source]) begin
        message.must_drop = message.source != message.target;
        message.may_lose  = 1;
      end
      if (lose_any) message.may_lose = 1;
      expected[message.source][message.target][message.channel].push_back(message);
      all.push_back(message);
    endfunction

    function void beat_accepted(stream_msg message);
      beats_accepted++;
      message.accepted++;
      message.last_accept = tb_clock::mesh_cycle;
    endfunction

    // Let every message not yet delivered that matches be cut or lost
    function void allow_loss(int source, int target);
      int count = 0;
      foreach (all[i]) begin
        if (all[i].done || all[i].lost) continue;
        if ((source < 0 || all[i].source == source) && (target < 0 || all[i].target == target)) begin
          all[i].may_lose = 1;
          count++;
        end
      end
      $display("[%0d] model: %0d messages may now be cut or lost (source %0d, target %0d)",
               tb_clock::mesh_cycle, count, source, target);
    endfunction

    // The receiving tile was reset, so its open messages are discarded
    function void void_open(int target);
      for (int s = 0; s < NT; s++) begin
        for (int c = 0; c < CHANNELS; c++) begin
          if (expected[s][target][c].size() != 0 && expected[s][target][c][0].position != 0) begin
            stream_msg message = expected[s][target][c].pop_front();
            message.lost = 1;
            voided++;
          end
        end
      end
    endfunction

    // Fail a beat that the sender had to drop
    function void check_dropped(stream_msg message, int k);
      if (message.drop_from < 0 || k < message.drop_from) return;
      fail($sformatf(
           "%s: beat %0d was delivered, expected the sender to drop beats %0d on, taken after the mesh reset",
           message.describe(),
           k,
           message.drop_from
           ));
      message.drop_from = -1;
    endfunction

    // Close a message at its last beat
    function void finish(stream_msg message, logic user, bit added);
      if (message.skipped && user !== 1'b1) begin
        fail($sformatf("%s lost beats and ended without TUSER", message.describe()));
      end else if (!message.skipped && user !== 1'b0) begin
        fail($sformatf("%s arrived whole with TUSER set", message.describe()));
      end
      if (message.must_drop) begin
        fail($sformatf("%s was sent to an unreachable tile and still arrived", message.describe()));
      end
      message.done      = 1;
      message.marked    = user === 1'b1;
      message.done_at   = tb_clock::mesh_cycle;
      message.end_added = added;
      if (added) end_beats_added++;
      if (message.skipped) begin
        delivered_marked++;
        marked_at[message.target]++;
      end else begin
        delivered_intact++;
      end
      expected[message.source][message.target][message.channel].pop_front();
    endfunction

    // One beat taken from m_axis
    function void delivered(int target, logic [3:0] tid, logic [7:0] tdest, logic [63:0] beat_data,
                            logic [7:0] beat_keep, logic beat_last, logic user);
      int source = field_tile(tdest);
      int channel = int'(tid);
      stream_msg message;
      int found_message;
      int found_beat;
      string seen;
      beats_delivered++;
      last_delivery = tb_clock::mesh_cycle;
      seen = $sformatf(
          "TID %0d TDEST %h TDATA %h TKEEP %h TLAST %b TUSER %b",
          tid,
          tdest,
          beat_data,
          beat_keep,
          beat_last,
          user
      );
      if ($isunknown(
              {tid, tdest, beat_keep, beat_last, user}
          ) || source < 0 || channel >= CHANNELS) begin
        fail($sformatf("tile %0d received a beat with a bad TID or TDEST: %s", target, seen));
        return;
      end
      for (int b = 0; b < 8; b++) begin
        if (beat_keep[b] && $isunknown(beat_data[8*b+:8]))
          fail($sformatf("tile %0d received unknown kept bytes: %s", target, seen));
      end
      if (expected[source][target][channel].size() == 0) begin
        fail($sformatf(
             "tile %0d received a beat of channel %0d.%0d with no message outstanding: %s",
             target,
             source,
             channel,
             seen
             ));
        return;
      end
      message = expected[source][target][channel][0];
      if (message.first_delivery < 0) message.first_delivery = tb_clock::mesh_cycle;

      // Continue the open message
      if (message.fits(message.position, beat_data, beat_keep, beat_last)) begin
        check_dropped(message, message.position);
        message.position++;
        if (beat_last) finish(message, user, 0);
        else if (user !== 1'b0)
          fail($sformatf("%s: TUSER on a beat that is not the last: %s", message.describe(), seen));
        return;
      end

      // End a message whose last segment was skipped
      if (beat_keep == 8'h00 && beat_last && user === 1'b1 && (message.position != 0 || message.may_lose)) begin
        if (!message.may_lose) begin
          fail($sformatf(
               "%s was cut at beat %0d although no loss was possible",
               message.describe(),
               message.position
               ));
        end
        message.skipped = 1;
        finish(message, user, 1);
        return;
      end

      // Skip ahead over beats or messages the model lets go
      found_message = -1;
      found_beat = -1;
      for (int i = 0; i < expected[source][target][channel].size() && found_message < 0; i++) begin
        stream_msg later = expected[source][target][channel][i];
        for (int k = (i == 0 ? message.position + 1 : 0); k < later.length(); k++) begin
          if (later.fits(k, beat_data, beat_keep, beat_last)) begin
            found_message = i;
            found_beat = k;
            break;
          end
        end
      end
      if (found_message < 0) begin
        fail($sformatf(
             "%s: beat %0d expected TDATA %h TKEEP %h TLAST %b, seen %s%s",
             message.describe(),
             message.position,
             message.data[message.position],
             message.keep[message.position],
             message.position == message.length() - 1,
             seen,
             origin(source, target, channel, beat_data, beat_keep, beat_last)
             ));
        return;
      end
      for (int i = 0; i < found_message; i++) begin
        stream_msg gone = expected[source][target][channel].pop_front();
        if (!gone.may_lose) fail($sformatf("%s was lost or overtaken", gone.describe()));
        else if (gone.position != 0)
          fail($sformatf(
               "%s lost its end and was not closed before the next message", gone.describe()));
        gone.lost = 1;
        lost_whole++;
      end
      message = expected[source][target][channel][0];
      if (message.first_delivery < 0) message.first_delivery = tb_clock::mesh_cycle;
      if (found_beat > message.position) begin
        if (!message.may_lose) begin
          fail($sformatf(
               "%s lost beats %0d to %0d although no loss was possible",
               message.describe(),
               message.position,
               found_beat - 1
               ));
        end
        message.skipped = 1;
      end
      check_dropped(message, found_beat);
      message.position = found_beat + 1;
      if (beat_last) finish(message, user, 0);
      else if (user !== 1'b0)
        fail($sformatf("%s: TUSER on a beat that is not the last: %s", message.describe(), seen));
    endfunction

    // Name the sent beat that a stray beat matches, for the failure report
    function string origin(int source, int target, int channel, logic [63:0] beat_data,
                           logic [7:0] beat_keep, logic beat_last);
      foreach (all[i]) begin
        stream_msg message = all[i];
        if (message.source != source || message.target != target || message.channel != channel)
          continue;
        for (int k = 0; k < message.length(); k++) begin
          if (message.fits(k, beat_data, beat_keep, beat_last))
            return $sformatf(", which is beat %0d of %s (delivered %0d, ended %b, TUSER %b)", k,
                             message.describe(), message.position, message.done, message.marked);
        end
      end
      return ", which matches no beat sent on the channel";
    endfunction

    // Messages not yet delivered that the model requires
    function int owed();
      int count = 0;
      foreach (all[i]) if (!all[i].done && !all[i].lost && !all[i].may_lose) count++;
      return count;
    endfunction

    // Messages not yet delivered, lost ones included
    function int open_count();
      int count = 0;
      foreach (all[i]) if (!all[i].done && !all[i].lost) count++;
      return count;
    endfunction

    // Check at the end that nothing is owed and nothing is half delivered
    function void final_check();
      foreach (all[i]) begin
        stream_msg message = all[i];
        if (message.done || message.lost) continue;
        if (!message.may_lose) begin
          fail($sformatf(
               "%s never arrived (%0d of its beats accepted, %0d delivered)",
               message.describe(),
               message.accepted,
               message.position
               ));
        end else if (message.position != 0 && open_end_allowed) begin
          $display("[%0d] model: %s is still open after %0d beats, its end was lost",
                   tb_clock::mesh_cycle, message.describe(), message.position);
          left_open++;
        end else if (message.position != 0) begin
          fail($sformatf("%s was delivered in part and never ended", message.describe()));
        end else begin
          message.lost = 1;
          lost_whole++;
        end
      end
    endfunction

    // List the messages not yet delivered, for a run that stops early
    function void report_open(int unsigned limit = 40);
      int unsigned shown = 0;
      foreach (all[i]) begin
        stream_msg message = all[i];
        if (message.done || message.lost) continue;
        if (shown++ >= limit) continue;
        $display(
            "[%0d] model: open %s, %0d beats taken, %0d delivered, may lose %b, must drop %b, first taken %0d, first delivered %0d",
            tb_clock::mesh_cycle, message.describe(), message.accepted, message.position,
            message.may_lose, message.must_drop, message.first_accept, message.first_delivery);
      end
      if (shown > limit)
        $display("[%0d] model: %0d more open messages", tb_clock::mesh_cycle, shown - limit);
    endfunction

    function string summary();
      return $sformatf(
          "%0d messages (%0d beats) sent, %0d beats received, %0d whole, %0d marked (%0d end beats added), %0d lost, %0d voided by a reset, %0d left open",
          messages_accepted,
          beats_accepted,
          beats_delivered,
          delivered_intact,
          delivered_marked,
          end_beats_added,
          lost_whole,
          voided,
          left_open
      );
    endfunction
  endclass

  // Receiver skips and forced segment losses, per tile
  // The backlog is what a counter that takes one count a mesh cycle would
  // still owe after each cycle's skips.
  class recv_watch;
    static bit          poison_on     [NT];
    static bit          poison_busy   [NT];
    static int unsigned poisoned      [NT];
    static int unsigned skips         [NT];
    static int unsigned backlog       [NT];
    static int unsigned backlog_peak  [NT];
    static int unsigned most_at_once  [NT];
    static longint      first_skip    [NT];
    static longint      last_skip     [NT];

    static function void skip_cycle(int tile, int unsigned count);
      if (count != 0) begin
        if (first_skip[tile] < 0) first_skip[tile] = tb_clock::mesh_cycle;
        last_skip[tile] = tb_clock::mesh_cycle;
      end
      skips[tile] += count;
      if (count > most_at_once[tile]) most_at_once[tile] = count;
      if (backlog[tile] + count != 0) backlog[tile] = backlog[tile] + count - 1;
      if (backlog[tile] > backlog_peak[tile]) backlog_peak[tile] = backlog[tile];
    endfunction

    static function void restart(int tile);
      backlog_peak[tile] = backlog[tile];
      most_at_once[tile] = 0;
      first_skip[tile] = -1;
      last_skip[tile] = -1;
    endfunction
  endclass

  // Stream chunk, bits 127:64 of a stream header flit
  typedef struct packed {
    bit [49:0] reserved;
    bit        last;
    bit        first;
    bit [3:0]  generation;
    bit [7:0]  seq;
  } stream_chunk_t;

  // Link words seen at each receiving tile, and the cuts placed there
  // A word dropped alone would be replayed by the link, so a cut holds the
  // receiver's valid low from the chosen word on. The link then dies by
  // heartbeat, and that word and the rest of the sender's replay buffer go
  // down with it.
  class link_force;
    static bit           cut         [NT][4];
    static longint       cut_cycle   [NT][4];

    // Cut at the n-th new stream head of a message type that crosses a link
    static bit           armed       [NT][4];
    static int           armed_msg   [NT][4];
    static int           armed_source[NT][4];
    static int           armed_last  [NT][4];
    static int           armed_seq   [NT][4];
    static int           armed_count [NT][4];

    // Cut at the next word of any kind, heartbeats included
    static bit           kill        [NT][4];

    // New stream heads per receiving tile, mesh index and message type
    static bit           seq_known   [NT][4];
    static bit     [3:0] seq_next    [NT][4];
    static int           heads       [NT][4] [8];

    // Arm a cut; last and seq of -1 match any value
    static function void arm(int tile, int index, lnc_pkg::msg_e msg, int source, int last, int seq,
                             int count);
      armed[tile][index] = 1;
      armed_msg[tile][index] = int'(msg);
      armed_source[tile][index] = source;
      armed_last[tile][index] = last;
      armed_seq[tile][index] = seq;
      armed_count[tile][index] = count;
      $display("[%0d] link: cut armed at tile %0d port %0d for head %0d of %s from tile %0d",
               tb_clock::mesh_cycle, tile, index, count, msg.name(), source);
    endfunction

    // Kill a link in both directions from its next word on
    static function void kill_link(int tile, int index);
      int far = neighbor(tile, index);
      kill[tile][index] = 1;
      if (far >= 0) kill[far][(index+2)%4] = 1;
      $display("[%0d] link: tile %0d port %0d and its far side to be cut at their next word",
               tb_clock::mesh_cycle, tile, index);
    endfunction

    static function bit killed(int tile, int index);
      int far = neighbor(tile, index);
      return cut[tile][index] && (far < 0 || cut[far][(index+2)%4]);
    endfunction

    static function void forget_all();
      foreach (seq_known[t, p]) seq_known[t][p] = 0;
    endfunction

    // A word arrives at a tile's mesh port; returns 1 when a cut starts with it
    static function bit word(int tile, int index, lnc_pkg::link_ctl_t ctl, bit [127:0] payload);
      lnc_pkg::head_t fields = lnc_pkg::head_t'(payload[63:0]);
      stream_chunk_t chunk = stream_chunk_t'(payload[127:64]);
      bit sequenced = ctl.has_flit || ctl.credit.op != lnc_pkg::CREDIT_NONE || ctl.circ.op != lnc_pkg::CIRC_NONE;
      if (kill[tile][index]) begin
        kill[tile][index] = 0;
        cut[tile][index] = 1;
        cut_cycle[tile][index] = tb_clock::mesh_cycle;
        $display("[%0d] link: tile %0d port %0d cut", tb_clock::mesh_cycle, tile, index);
        return 1;
      end
      if (!sequenced) return 0;

      // Skip replayed words
      if (seq_known[tile][index] && ctl.seq != seq_next[tile][index]) return 0;
      seq_known[tile][index] = 1;
      seq_next[tile][index]  = ctl.seq + 4'd1;
      if (!ctl.has_flit || !(ctl.sb.kind inside {lnc_pkg::FLIT_HEAD, lnc_pkg::FLIT_SINGLE}))
        return 0;
      if (fields.ptype != lnc_pkg::PKT_DATA) return 0;
      heads[tile][index][fields.msg]++;
      if (!armed[tile][index] || int'(fields.msg) != armed_msg[tile][index]) return 0;
      if (fields.src != tile_field(armed_source[tile][index])) return 0;
      if (armed_last[tile][index] >= 0 && chunk.last != armed_last[tile][index]) return 0;
      if (armed_seq[tile][index] >= 0 && chunk.seq != armed_seq[tile][index]) return 0;

      // Start the cut at the chosen head
      armed_count[tile][index]--;
      if (armed_count[tile][index] != 0) return 0;
      armed[tile][index] = 0;
      cut[tile][index] = 1;
      cut_cycle[tile][index] = tb_clock::mesh_cycle;
      $display(
          "[%0d] link: %s head from tile %0d (seq %0d, first %b, last %b) dropped at tile %0d port %0d, link cut",
          tb_clock::mesh_cycle, fields.msg.name(), armed_source[tile][index], chunk.seq,
          chunk.first, chunk.last, tile, index);
      return 1;
    endfunction
  endclass

endpackage
