// The framer's discards in front of a burst while egress is stalled

localparam int unsigned HoldFillAccount = 1;
localparam int unsigned HoldHotInstrument = 3;
localparam int HoldEgressLimit = int'(EgressDepth) - 32;
localparam int HoldMargin = 8;
localparam int HoldVictimBeats = 24;
localparam int HoldBurstBeats = 24;
localparam int HoldOpenDelay = 20;
localparam int HoldQuoteBeatsMax = 257 / LaneCount;
localparam int HoldBadCount = 300;

typedef enum int {
  HoldTypeError,
  HoldCountError,
  HoldFramingEarly,
  HoldFramingLate,
  HoldKillAbort
} hold_discard_e;

// Passing entries, every one on the same slot, so that the write pool never holds the ingress
function automatic void add_hot_quotes(ptr_msg msg, int entries);
  repeat (entries) begin
    int bid = 1000 - $urandom_range(100);
    msg.add_quote(HoldHotInstrument, bid, bid + $urandom_range(100, 1), $urandom_range(1000),
                  $urandom_range(1000));
  end
endfunction

// Passing mass quotes of the fill account, back to back, that take exactly the given beats. A
// small-build quote needs two beats at least, so no remainder of one is left.
function automatic void send_hot_beats(ptr_env env, int beats, ref ptr_msg sent[$]);
  while (beats > 0) begin
    int take = (beats > HoldQuoteBeatsMax) ? HoldQuoteBeatsMax : beats;
    ptr_msg msg = env.engine.mass_quote(0, HoldFillAccount);
    if (beats - take == 1) take--;
    add_hot_quotes(msg, take * LaneCount - 1);
    msg.gap_before = 0;
    msg.gap_inside = 0;
    env.engine.send(msg, 1);
    void'(expect_msg(msg, OutPass));
    sent.push_back(msg);
    beats -= take;
  end
endfunction

// With egress ready low, passing quotes fill the egress path to HoldMargin beats below the hold,
// counting the victim's beats that stay. The victim follows at full load and a burst behind it, so
// the hold rises and falls as the victim's beats stop counting. Egress opens HoldOpenDelay edges
// after the victim's last beat. A held victim's beats stop counting only once its revealing beat
// is in, so a late framing error in reject-message mode gets a fill that leaves that beat room,
// or the stalled egress would keep it out for good. A kill abort comes from a session kill of
// another session, timed so that the victim's beat 4 is taken at k + 8 and the message is dropped
// whole.
task automatic discard_hold_case(ptr_env env, hold_discard_e kind, int unsigned account,
                                 longint delay);
  bit reject = env.mode_of[account] == ModeReject;
  int revealing = -1;
  int stay = 0;
  int fill_beats;
  int held_in_window = 0;
  int mismatches = 0;
  int count = 0;
  longint k = -1;
  longint open_edge;
  longint victim_edges[$];
  int taken[longint];
  int gone[longint];
  ptr_msg fills[$];
  ptr_msg bursts[$];
  ptr_msg victim;
  ptr_expect item;

  victim = env.engine.mass_quote(0, account);
  add_hot_quotes(victim, HoldVictimBeats * LaneCount - 1);
  victim.gap_before = 0;
  victim.gap_inside = 0;
  case (kind)
    HoldTypeError: victim.msg_type = 0;
    HoldCountError: begin
      victim.count_fixed = 1'b1;
      victim.count = HoldBadCount;
    end
    HoldFramingEarly, HoldFramingLate: begin
      revealing = (kind == HoldFramingEarly) ? 2 : int'(LatencyL) - 6 + 2;
      victim.frame = FrameKeep;
      victim.frame_beat = revealing;
    end
    default: revealing = 4;
  endcase
  if (kind == HoldFramingLate) stay = reject ? 2 : revealing + 1;
  fill_beats = HoldEgressLimit - HoldMargin - stay;
  $display("%s in %s mode behind %0d beats", kind.name(), reject ? "reject-message" : "neutralize",
           fill_beats);

  // Stall egress, then fill, victim and burst
  env.egress.ready_percent = 0;
  env.cycles(4);
  env.ready_log.delete();
  env.ready_log_on = 1'b1;
  review_ingress_edges.delete();
  review_ingress_on = 1'b1;
  send_hot_beats(env, fill_beats, fills);
  env.engine.send(victim, 1);
  case (kind)
    HoldTypeError: begin
      env.engine.next_sequence[0] = victim.seq_num;
      void'(expect_msg(victim, OutDropped, ReasonType));
    end
    HoldKillAbort: void'(expect_msg(victim, OutDropped, ReasonKill));
    HoldFramingLate: begin
      if (reject) void'(expect_msg(victim, OutDropped, ReasonLength));
      else begin
        item = expect_msg(victim, OutAborted, ReasonLength);
        item.abort_beat = revealing;
      end
    end
    default: void'(expect_msg(victim, OutDropped, ReasonLength));
  endcase
  send_hot_beats(env, HoldBurstBeats, bursts);

  if (kind == HoldKillAbort) begin
    env.engine.wait_accepted(fills[0]);
    k = fills[0].first_edge + fill_beats + revealing - 8;
    wait_edge(env, k - delay);
    env.host.kill(ScopeSession, OtherSession);
    env.check(env.model.kill_change_edge == k, $sformatf(
              "session kill at edge %0d, wanted %0d", env.model.kill_change_edge, k));
  end

  env.engine.wait_accepted(victim, HoldVictimBeats);
  open_edge = victim.last_edge + HoldOpenDelay;
  wait_edge(env, open_edge);
  env.egress.ready_percent = 100;
  env.engine.wait_idle();
  env.ready_log_on  = 1'b0;
  review_ingress_on = 1'b0;
  finish_checks(env);
  if (kind == HoldKillAbort) begin
    env.check(victim.first_edge + revealing == k + 8, $sformatf(
              "the victim started at k + %0d, wanted k + %0d", victim.first_edge - k, 8 - revealing
              ));
    env.host.unkill(ScopeSession, OtherSession);
  end

  // Edge at which each beat stops counting: the framer's discards at t + L, the beats of a message
  // dropped whole at their due edge, sent beats not before egress opens
  foreach (review_ingress_edges[i]) taken[review_ingress_edges[i]] = 1;
  beats_taken(victim, victim_edges);
  env.check(victim_edges.size() == HoldVictimBeats, $sformatf(
            "%0d beats of the victim taken, expected %0d", victim_edges.size(), HoldVictimBeats));
  foreach (victim_edges[i]) begin
    longint t = victim_edges[i];
    longint stop;
    if (revealing < 0 || i > revealing) stop = t + LatencyL;
    else if (reject) stop = victim_edges[revealing] + LatencyM;
    else if (kind == HoldFramingLate) stop = -1;
    else stop = t + LatencyL;
    if (stop >= 0) gone[stop] = gone.exists(stop) ? gone[stop] + 1 : 1;
  end

  // The session kill's one mass cancel waits from k + 6 and enters at k + 9 behind the abort, so
  // it holds the cycles from k + 8 and k + 9 and counts from k + 10
  if (kind == HoldKillAbort) taken[k+10] = 1;

  // Ready sampled at edge e + 1 belongs to the cycle that starts at e, held when the count after
  // e reaches the limit
  for (longint e = fills[0].first_edge; e <= open_edge; e++) begin
    bit held;
    if (taken.exists(e)) count++;
    if (gone.exists(e)) count -= gone[e];
    held = count >= HoldEgressLimit || (kind == HoldKillAbort && (e == k + 8 || e == k + 9));
    if (kind == HoldKillAbort && e == k + 8)
      env.check(count < HoldEgressLimit, "the mass cancel would wait for the egress path");
    if (e < victim.first_edge || !env.ready_log.exists(e + 1)) continue;
    if (!env.ready_log[e+1] && e <= victim.last_edge + LatencyL) held_in_window++;
    if (env.ready_log[e+1] == held) begin
      mismatches++;
      if (mismatches <= 8)
        $display(
            "ready %0b in the cycle from edge %0d (victim + %0d), egress count %0d",
            env.ready_log[e+1],
            e,
            e - victim.first_edge,
            count
        );
    end
  end
  $display("%s: victim at edges %0d to %0d, %0d held cycles while its beats could count",
           kind.name(), victim.first_edge, victim.last_edge, held_in_window);
  env.check(held_in_window > 0, "the egress hold never rose while the victim's beats counted");
  env.check(mismatches == 0, $sformatf(
            "ingress ready differs from the egress count at %0d edges", mismatches));
endtask

task automatic test_discard_hold_edges(ptr_env env);
  longint delay;
  int unsigned accounts[2] = '{0, 2};
  env.bring_up();
  start_review(env);
  write_delay(env, delay);
  foreach (accounts[a]) begin
    for (int kind = HoldTypeError; kind <= HoldKillAbort; kind++) begin
      discard_hold_case(env, hold_discard_e'(kind), accounts[a], delay);
    end
  end
  check_message_counters(env);
endtask
