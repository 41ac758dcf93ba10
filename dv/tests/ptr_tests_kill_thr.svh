// Kill and throttle seen at the ports

// A throttled message, an account kill, the pin and an unkill, judged by the model
task automatic test_kill_throttle_smoke(ptr_env env);
  ptr_msg msg;

  env.bring_up();

  // Account 1 may send two messages per millisecond, so the third of a burst is throttled
  env.host.cfg_throttle(1, 1, 2, 1000);
  env.cycles(16);
  env.engine.set_full_load();
  for (int i = 0; i < 3; i++) begin
    msg = env.engine.mass_cancel(0, 1);
    env.engine.send(msg);
    void'(expect_msg(msg, (i < 2) ? OutPass : OutDropped, (i < 2) ? -1 : ReasonThrottle));
  end
  env.drain();

  // An account kill drops that account's messages and injects its mass cancels
  env.host.kill(2, 0, 1);
  env.cycles(40);
  msg = env.engine.mass_cancel(0, 1);
  env.engine.send(msg);
  void'(expect_msg(msg, OutDropped, ReasonKill));
  msg = env.engine.mass_cancel(0, 0);
  env.engine.send(msg);
  void'(expect_msg(msg, OutPass));
  env.drain();
  env.host.unkill(2, 0, 1);
  env.cycles(16);

  // The pin kills every session while it is high
  env.set_kill_pin(1'b1);
  env.cycles(40);
  msg = env.engine.mass_cancel(0, 0);
  env.engine.send(msg);
  void'(expect_msg(msg, OutDropped, ReasonKill));
  env.drain();
  env.set_kill_pin(1'b0);
  env.cycles(16);
  msg = env.engine.mass_cancel(0, 0);
  env.engine.send(msg);
  void'(expect_msg(msg, OutPass));
  finish_checks(env);
endtask
