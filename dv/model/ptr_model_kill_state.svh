// Kill flags of every scope
class ptr_model_kill_state;

  bit all_host;
  bit all_watchdog;
  bit pin;
  bit session[SessionCount];
  bit account[int];

  function new();
    clear();
  endfunction

  function void clear();
    all_host = 1'b0;
    all_watchdog = 1'b0;
    pin = 1'b0;
    foreach (session[s]) session[s] = 1'b0;
    account.delete();
  endfunction

  function bit all();
    return all_host || all_watchdog || pin;
  endfunction

  function bit any();
    if (all()) return 1'b1;
    foreach (session[s]) begin
      if (session[s]) return 1'b1;
    end
    foreach (account[a]) begin
      if (account[a]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit account_killed(int id);
    return account.exists(id) && account[id];
  endfunction

  function bit in_scope(bit [7:0] session_id, bit [15:0] account_id);
    if (all()) return 1'b1;
    if (int'(session_id) < SessionCount && session[int'(session_id)]) return 1'b1;
    return account_killed(int'(account_id));
  endfunction

  function void apply(kill_event_t event_in);
    case (event_in.scope)
      2'd0: begin
        if (event_in.from_pin) begin
          pin = event_in.kill;
        end else if (event_in.from_watchdog) begin
          all_watchdog = event_in.kill;
        end else if (event_in.kill) begin
          all_host = 1'b1;
        end else if (!pin) begin
          all_host = 1'b0;
          all_watchdog = 1'b0;
        end
      end
      2'd1: begin
        if (int'(event_in.session) < SessionCount) session[int'(event_in.session)] = event_in.kill;
      end
      2'd2: begin
        account[int'(event_in.account)] = event_in.kill;
      end
      default: ;
    endcase
  endfunction

  function bit [31:0] state_word();
    bit [31:0] word;
    word = '0;
    word[0] = all();
    word[1] = pin;
    word[2] = all_watchdog;
    foreach (session[s]) word[8+s] = session[s];
    return word;
  endfunction

endclass
