// Cycle-exact egress and notice checks against the reference model
package ptr_scoreboard_pkg;
  import ptr_cfg_pkg::*;
  import ptr_model_pkg::*;

  // The class is named by the testbench contract, not after the file
  /* verilator lint_off DECLFILENAME */
  class ptr_scoreboard;

    localparam int Egress = 0;
    localparam int Notice = 1;
    localparam int Lookahead = 64;
    localparam int ByteTotal = int'(DataWidth / 8);

    ptr_model model;
    int errors;

    // Measured figures
    longint stall_cycles;
    longint latency_l_min;
    longint latency_l_max;
    int latency_l_count;
    longint latency_m_min;
    longint latency_m_max;
    int latency_m_count;

    // Egress history for the exact conditions of L and M
    longint egress_last_transfer;
    bit egress_ready_at[longint];

    // One report per expected beat for early and late, per stream
    bit flagged_early[2];
    bit flagged_late[2];

    // Notice hold
    localparam int NoticeHoldCount = 24;
    bit notice_hold;
    bit flagged_hold;
    int notice_waiting;

    // Write pool hold
    localparam int PoolErrorLimit = 10;
    int pool_errors;
    longint pool_hold_cycles;

    function new(ptr_model reference_model);
      model = reference_model;
      errors = 0;
      stall_cycles = 0;
      latency_l_min = 0;
      latency_l_max = 0;
      latency_l_count = 0;
      latency_m_min = 0;
      latency_m_max = 0;
      latency_m_count = 0;
      egress_last_transfer = -1;
      foreach (flagged_early[s]) begin
        flagged_early[s] = 1'b0;
        flagged_late[s]  = 1'b0;
      end
    endfunction

    function void fail(string text);
      errors++;
      $error("[scoreboard] %s", text);
    endfunction

    function bit after_reset(longint e);
      return model.reset_calls != 0 && model.last_reset_edge != e;
    endfunction

    function void ingress_edge(longint e, bit tvalid, bit tready);
      if (!after_reset(e)) return;
      if (tvalid && !tready) begin
        stall_cycles++;
        model.note_stall();
      end
    endfunction

    // Expected queues of the model
    function int queue_size(int stream);
      return (stream == Egress) ? model.egress_q.size() : model.notice_q.size();
    endfunction

    function exp_beat_t queue_at(int stream, int index);
      if (stream == Egress) return model.egress_q[index];
      return model.notice_q[index];
    endfunction

    function void queue_drop(int stream, int count);
      repeat (count) begin
        if (stream == Egress) void'(model.egress_q.pop_front());
        else void'(model.notice_q.pop_front());
      end
      flagged_early[stream] = 1'b0;
      flagged_late[stream]  = 1'b0;
    endfunction

    function bit beat_matches(int stream, exp_beat_t expected, bit [DataWidth-1:0] data,
                              bit [DataWidth/8-1:0] keep, bit last, bit user);
      if (keep != expected.keep || last != expected.last) return 1'b0;
      if (stream == Egress && user != expected.user) return 1'b0;
      for (int i = 0; i < ByteTotal; i++) begin
        if (expected.compare[i] && data[8*i+:8] != expected.data[8*i+:8]) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Same beat with a few fields changed, as opposed to a beat of another message
    static function bit resembles(exp_beat_t expected, bit [DataWidth-1:0] data,
                                  bit [DataWidth/8-1:0] keep);
      int differ;
      if (keep != expected.keep) return 1'b0;
      differ = 0;
      for (int i = 0; i < ByteTotal; i++) begin
        if (expected.compare[i] && data[8*i+:8] != expected.data[8*i+:8]) differ++;
      end
      return differ <= ByteTotal / 4;
    endfunction

    static function longint latest(exp_beat_t expected);
      return (expected.deadline > expected.due) ? expected.deadline : expected.due;
    endfunction

    function void measure(longint e, exp_beat_t expected);
      longint exact_edge;
      longint figure;
      if (!expected.first || expected.message < 0 || expected.deadline != 0) return;
      exact_edge = expected.held ? expected.t_last + LatencyM : expected.t_first + LatencyL;
      if (!egress_ready_at.exists(exact_edge) || !egress_ready_at[exact_edge]) return;
      if (egress_last_transfer >= exact_edge) return;
      if (expected.held) begin
        figure = e - expected.t_last;
        if (latency_m_count == 0 || figure < latency_m_min) latency_m_min = figure;
        if (latency_m_count == 0 || figure > latency_m_max) latency_m_max = figure;
        latency_m_count++;
      end else begin
        figure = e - expected.t_first;
        if (latency_l_count == 0 || figure < latency_l_min) latency_l_min = figure;
        if (latency_l_count == 0 || figure > latency_l_max) latency_l_max = figure;
        latency_l_count++;
      end
    endfunction

    // A transfer that is not the head is matched against the next expected beats, so one
    // missing or extra message costs its own errors and the rest of the test stays aligned.
    function void transfer(int stream, string name, longint e, bit [DataWidth-1:0] data,
                           bit [DataWidth/8-1:0] keep, bit last, bit user);
      exp_beat_t head;
      int found;
      if (queue_size(stream) == 0) begin
        fail($sformatf(
             "%s edge %0d: beat with nothing expected (keep %h last %0b data %h)",
             name,
             e,
             keep,
             last,
             data
             ));
        return;
      end

      found = -1;
      for (int i = 0; i < queue_size(stream) && i < Lookahead; i++) begin
        if (beat_matches(stream, queue_at(stream, i), data, keep, last, user)) begin
          found = i;
          break;
        end
      end

      if (found < 0) begin
        head = queue_at(stream, 0);
        if (e < head.due || !resembles(head, data, keep)) begin
          fail($sformatf(
               "%s edge %0d: unexpected beat (keep %h last %0b user %0b data %h)",
               name,
               e,
               keep,
               last,
               user,
               data
               ));
          return;
        end
        fail($sformatf(
             {
               "%s edge %0d: message %0d beat differs\n",
               "  expected keep %h last %0b user %0b data %h\n",
               "  seen     keep %h last %0b user %0b data %h"
             },
             name,
             e,
             head.message,
             head.keep,
             head.last,
             head.user,
             head.data,
             keep,
             last,
             user,
             data
             ));
        if (stream == Egress) measure(e, head);
        queue_drop(stream, 1);
        return;
      end

      if (found > 0) begin
        fail($sformatf(
             "%s edge %0d: %0d expected beats missing, from message %0d",
             name,
             e,
             found,
             queue_at(
                 stream, 0
             ).message
             ));
        queue_drop(stream, found);
      end
      head = queue_at(stream, 0);
      if (e < head.due && !flagged_early[stream]) begin
        fail($sformatf(
             "%s edge %0d: message %0d beat sent before its due edge %0d",
             name,
             e,
             head.message,
             head.due
             ));
      end
      if (stream == Egress) measure(e, head);
      queue_drop(stream, 1);
    endfunction

    function void stream_edge(int stream, string name, longint e, bit tvalid, bit tready,
                              bit [DataWidth-1:0] data, bit [DataWidth/8-1:0] keep, bit last,
                              bit user);
      exp_beat_t head;
      if (tvalid && tready) begin
        transfer(stream, name, e, data, keep, last, user);
        if (stream == Egress) egress_last_transfer = e;
        return;
      end
      if (queue_size(stream) == 0) return;
      head = queue_at(stream, 0);
      if (tvalid && e < head.due && !flagged_early[stream]) begin
        fail($sformatf(
             "%s edge %0d: valid before due edge %0d (message %0d)", name, e, head.due, head.message
             ));
        flagged_early[stream] = 1'b1;
      end
      if (!tvalid && tready && e >= latest(head) && !flagged_late[stream]) begin
        fail($sformatf(
             "%s edge %0d: beat due at %0d (message %0d) not transferred",
             name,
             e,
             latest(
                 head
             ),
             head.message
             ));
        flagged_late[stream] = 1'b1;
      end
    endfunction

    function void egress_edge(longint e, bit tvalid, bit tready, bit [DataWidth-1:0] data,
                              bit [DataWidth/8-1:0] keep, bit last, bit user);
      // Outputs mean nothing before the first reset
      if (!after_reset(e)) return;
      egress_ready_at[e] = tready;
      if (egress_ready_at.exists(e - 4096)) egress_ready_at.delete(e - 4096);
      stream_edge(Egress, "egress", e, tvalid, tready, data, keep, last, user);
    endfunction

    function void notice_edge(longint e, bit tvalid, bit tready, bit [DataWidth-1:0] data,
                              bit [DataWidth/8-1:0] keep, bit last);
      if (!after_reset(e)) return;
      stream_edge(Notice, "notice", e, tvalid, tready, data, keep, last, 1'b0);
    endfunction

    // Notice hold of the ingress: with 8 or more notices counted from t_last + 6 and not yet
    // fully sent at edge e, ingress ready is low in the cycle after e
    function void ready_edge(longint e, bit ing_ready);
      bit counted[int];
      if (!after_reset(e)) return;
      if (notice_hold && ing_ready && !flagged_hold) begin
        fail($sformatf("ingress ready high at edge %0d with %0d notices waiting", e, notice_waiting));
        flagged_hold = 1'b1;
      end
      if (!notice_hold) flagged_hold = 1'b0;
      foreach (model.notice_q[i]) begin
        if (model.notice_q[i].t_last + NoticeDelay - 1 <= e) counted[model.notice_q[i].message] = 1'b1;
      end

      // Write pool hold of the cycle that started at e - 1, both ways where nothing else can hold
      if (model.init_seen && e > model.pool_inexact_until) begin
        bit pool_hold;
        pool_hold = model.pool.hold(e - 1);
        if (pool_hold && ing_ready) begin
          pool_errors++;
          if (pool_errors <= PoolErrorLimit)
            fail($sformatf("ingress ready high at edge %0d with the write pool count %0d", e,
                           model.pool.count_after[e-2]));
        end
        if (!pool_hold && !ing_ready && !notice_hold && !model.other_hold_possible(e - 1)) begin
          pool_errors++;
          if (pool_errors <= PoolErrorLimit)
            fail($sformatf("ingress ready low at edge %0d with no hold, write pool count %0d", e,
                           model.pool.count_after.exists(e - 2) ? model.pool.count_after[e-2] : -1));
        end
        if (pool_hold) pool_hold_cycles++;
      end
      notice_waiting = counted.size();
      notice_hold = notice_waiting >= NoticeHoldCount;
    endfunction

    function void final_check();
      if (model.egress_q.size() != 0) begin
        fail($sformatf(
             "%0d expected egress beats never seen, first due at edge %0d",
             model.egress_q.size(),
             model.egress_q[0].due
             ));
      end
      if (model.notice_q.size() != 0) begin
        fail($sformatf(
             "%0d expected notice beats never seen, first due at edge %0d",
             model.notice_q.size(),
             model.notice_q[0].due
             ));
      end
      if (latency_l_count > 0) begin
        $display("[scoreboard] L measured %0d to %0d cycles over %0d messages (specified %0d)",
                 latency_l_min, latency_l_max, latency_l_count, LatencyL);
      end else begin
        $display("[scoreboard] L not measured, no message met its exact conditions");
      end
      if (latency_m_count > 0) begin
        $display("[scoreboard] M measured %0d to %0d cycles over %0d messages (specified %0d)",
                 latency_m_min, latency_m_max, latency_m_count, LatencyM);
      end else begin
        $display("[scoreboard] M not measured, no message met its exact conditions");
      end
      $display("[scoreboard] ingress stall cycles %0d, write pool hold predicted in %0d cycles",
               stall_cycles, pool_hold_cycles);
      $display("[scoreboard] write pool count at most %0d", model.pool.count_max);
      if (model.pool.overflowed) fail("the model's write pool ran out of entries");
      if (model.unpredictable != 0) begin
        $display("[scoreboard] %0d model predictions were not exact", model.unpredictable);
      end
      $display("[scoreboard] %0d errors", errors);
    endfunction

  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
