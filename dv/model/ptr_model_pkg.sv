// Transaction-level reference model of the gate
package ptr_model_pkg;
  import ptr_cfg_pkg::*;

  // The package holds several classes, and the model decodes whole words and reads message
  // fields through handles, which the lint does not follow.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */

  `include "ptr_model_defs.svh"
  `include "ptr_model_count_log.svh"
  `include "ptr_model_undo.svh"
  `include "ptr_model_message.svh"
  `include "ptr_model_kill_state.svh"
  `include "ptr_model_pool.svh"
  `include "ptr_model_audit.svh"
  `include "ptr_model_framer.svh"
  `include "ptr_model_order_banks.svh"
  `include "ptr_model_instrument_store.svh"
  `include "ptr_model_md.svh"
  `include "ptr_model_state.svh"
  `include "ptr_model_entry.svh"
  `include "ptr_model_message_flow.svh"
  `include "ptr_model_control.svh"

  class ptr_model extends ptr_model_control;
    function new();
      super.new();
    endfunction
  endclass

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

endpackage
