// Assertions of the kill unit
module ptr_kill_chk
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    watchdog_fire,
    input logic [CsrDataWidth-1:0] csr_kill_watchdog_period_i,
    input logic                    all_watchdog_q,
    input logic                    all_unkill,
    input logic [SessionCount-1:0] session_q,
    input logic [SessionCount-1:0] seen_session,
    input logic [SessionCount-1:0] session_set,
    input logic [SessionCount-1:0] pending_session_q,
    input logic [AccountCount-1:0] account_set,
    input logic [AccountCount-1:0] pending_account_q,
    input logic                    kill_ing_inject_valid_o,
    input logic                    ing_kill_inject_ready_i,
    input logic                    start_account,
    input logic [SessionCount-1:0] csr_kill_session_enable_i,
    input logic                    hit_s1,
    input beat_t                   beat_s1
);

  // Only the control fields of the beat are checked here
  logic unused_beat;

  assign unused_beat = ^beat_s1;

  // Watchdog
  watchdog_period_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watchdog_fire |-> csr_kill_watchdog_period_i != '0);

  watchdog_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    all_watchdog_q && !all_unkill |-> !watchdog_fire);

  // New messages see the session kills three edges late
  seen_delay_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ##3 seen_session == $past(session_q, 3));

  // Scope hits only on first beats of real messages
  hit_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hit_s1 |-> beat_s1.valid && beat_s1.first && !beat_s1.inject);

  // A waiting mass cancel is never lost
  session_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    session_set != '0 |=> (pending_session_q & $past(session_set)) == $past(session_set));

  account_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    account_set != '0 |=> (pending_account_q & $past(account_set)) == $past(account_set));

  request_while_waiting_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending_session_q != '0 |-> kill_ing_inject_valid_o);

  // A waiting account with a session to send on is always offered, so injection never pauses
  // while it waits and no message can slip in ahead of it
  account_request_while_waiting_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending_account_q != '0 && csr_kill_session_enable_i != '0 |-> kill_ing_inject_valid_o);

  // A request holds until the framer takes it. The one exception is an account group that has
  // not started yet, which is dropped with every waiting account once no session is enabled.
  inject_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kill_ing_inject_valid_o && !ing_kill_inject_ready_i |=> kill_ing_inject_valid_o
        || ($past(start_account) && csr_kill_session_enable_i == '0));
endmodule

bind ptr_kill ptr_kill_chk u_ptr_kill_chk (.*);
