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

    // Ingress ready: notices counted per edge, ready per edge, checked behind the judging
    localparam int NoticeHoldCount = 24;
    localparam int ReadyErrorLimit = 10;
    int notice_waiting;
    bit notice_hold_at[longint];
    bit ready_seen[longint];
    longint ready_checked;
    int ready_errors;
    longint pool_hold_cycles;

    // Exposure invariant of the model
    longint invariant_activity;
    int invariant_checks;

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
      ready_checked = -1;
      ready_errors = 0;
      pool_hold_cycles = 0;
      invariant_activity = -1;
      invariant_checks = 0;
      foreach (flagged_early[s]) begin
        flagged_early[s] = 1'b0;
        flagged_late[s]  = 1'b0;
      end
    endfunction

    function void fail(string text);
      if (model.trial) begin
        model.trial_errors++;
        $display("[scoreboard] trial: %s", text);
        return;
      end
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
        model.note_stall(e);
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
      if (model.verbose) begin
        $display("[scoreboard] %s edge %0d: keep %h last %0b data %h", name, e, keep, last,
                 data[127:0]);
      end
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
      if (stream == Egress) begin
        measure(e, head);
        model.note_egress_transfer(e);
      end
      if (head.last) model.note_last_sent(stream == Egress, head.message, e);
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
      check_model_exposure(e);
    endfunction

    function void notice_edge(longint e, bit tvalid, bit tready, bit [DataWidth-1:0] data,
                              bit [DataWidth/8-1:0] keep, bit last);
      if (!after_reset(e)) return;
      stream_edge(Notice, "notice", e, tvalid, tready, data, keep, last, 1'b0);
    endfunction

    // Ingress ready against the holds. The ready sampled at edge e belongs to the cycle that
    // started at e - 1, and the model's holds of a cycle are known once its judging has reached
    // the cycle's first edge, a few edges behind the ports.
    function void ready_edge(longint e, bit ing_ready);
      bit counted[int];
      if (!after_reset(e)) return;
      ready_seen[e] = ing_ready;
      foreach (model.notice_q[i]) begin
        if (model.notice_q[i].t_last + NoticeDelay - 1 <= e) counted[model.notice_q[i].message] = 1'b1;
      end
      notice_waiting = counted.size();
      notice_hold_at[e] = notice_waiting >= NoticeHoldCount;
      if (ready_checked < model.last_reset_edge) ready_checked = model.last_reset_edge;
      while (ready_checked < model.stepped_edge) begin
        ready_checked++;
        check_ready(ready_checked);
      end
      if (ready_seen.exists(e - 64)) ready_seen.delete(e - 64);
      if (notice_hold_at.exists(e - 64)) notice_hold_at.delete(e - 64);
    endfunction

    // Cycle c: ready low when a hold is certain, high when none is possible
    function void check_ready(longint c);
      bit ready;
      bit notice_hold;
      bit certain;
      bit possible;
      if (!ready_seen.exists(c + 1) || !model.hold_certain_at.exists(c)) return;
      ready = ready_seen[c+1];
      notice_hold = notice_hold_at.exists(c) && notice_hold_at[c];
      certain = model.hold_certain_at[c];
      possible = model.hold_possible_at[c];
      if (model.pool.hold(c)) pool_hold_cycles++;
      if (ready && (certain || notice_hold)) begin
        ready_errors++;
        if (ready_errors <= ReadyErrorLimit)
          fail($sformatf("ingress ready high in the cycle from edge %0d with a hold:%s%s", c,
                         model.hold_reason_at[c], notice_hold ? " notices" : ""));
      end
      if (!ready && !certain && !possible && !notice_hold) begin
        ready_errors++;
        if (ready_errors <= ReadyErrorLimit)
          fail($sformatf("ingress ready low in the cycle from edge %0d with no hold, write pool count %0d",
                         c, model.pool.count_after.exists(c - 1) ? model.pool.count_after[c-1] : -1));
      end
    endfunction

    // Exposure invariant of the model at its quiet points: every account's headroom is its gross
    // limit less the exposure of its slots
    function void check_model_exposure(longint e);
      if (!model.exposure_quiet(e) || model.last_activity == invariant_activity) return;
      invariant_activity = model.last_activity;
      invariant_checks++;
      foreach (model.accounts[a]) begin
        longint gross_less;
        gross_less = longint'(model.accounts[a].gross_limit) - model.exposure(a);
        if (model.headroom(a) != gross_less)
          fail($sformatf("model exposure invariant: account %0d headroom %0d, gross less exposure %0d",
                         a, model.headroom(a), gross_less));
      end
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
      $display("[scoreboard] write pool count at most %0d, open-order queue at most %0d, instrument store at most %0d",
               model.pool.count_max, model.order_banks.level_max, model.instrument_store.level_max);
      $display("[scoreboard] model exposure invariant checked at %0d quiet points", invariant_checks);
      if (model.pool.overflowed) fail("the model's write pool ran out of entries");
      if (model.audit.errors != 0) begin
        errors += model.audit.errors;
        $display("[scoreboard] %0d audit port errors", model.audit.errors);
      end
      $display("[scoreboard] audit records dropped by the model %0d", model.audit.drops);
      model.finish_reads();
      errors += model.read_errors;
      if (model.unpredictable != 0) begin
        $display("[scoreboard] %0d model predictions were not exact", model.unpredictable);
      end
      $display("[scoreboard] %0d errors", errors);
    endfunction

  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
