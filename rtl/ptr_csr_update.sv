// Staging registers and the update queue
module ptr_csr_update
  import ptr_pkg::*;
  import ptr_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                              csr_update_stage_index_write_i,
    input logic         [StageWordCount-1:0] csr_update_stage_data_write_i,
    input logic                              csr_update_commit_i,
    input update_kind_e                      csr_update_commit_kind_i,
    input logic         [  CsrDataWidth-1:0] csr_wdata_i,
    input logic                              top_csr_init_done_i,
    input logic                              ing_csr_update_pop_i,

    output logic                                            csr_ing_update_valid_o,
    output update_t                                         csr_ing_update_o,
    output logic    [QueueLevelWidth-1:0]                   update_csr_level_o,
    output logic                                            update_csr_full_o,
    output logic    [StageIndexWidth-1:0]                   update_csr_stage_index_o,
    output logic    [ StageWordCount-1:0][CsrDataWidth-1:0] update_csr_stage_data_o,
    output logic    [   CsrDataWidth-1:0]                   update_csr_applied_o
);

  localparam int unsigned QueuePointerWidth = $clog2(UpdateQueueDepth);
  localparam int unsigned AgeWidth = (UpdateDelay > 2) ? $clog2(UpdateDelay) : 1;
  localparam logic [AgeWidth-1:0] AgeMature = AgeWidth'(UpdateDelay - 1);

  logic         [QueueLevelWidth-1:0] level_q;
  logic                               queue_full;
  logic                               queue_changes;
  logic                               commit_fire;
  update_kind_e                       commit_kind;

  assign commit_fire = csr_update_commit_i;
  assign commit_kind = csr_update_commit_kind_i;

  // Staging registers
  logic [StageIndexWidth-1:0]                   stage_index_q;
  logic [ StageWordCount-1:0][CsrDataWidth-1:0] stage_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_index_q <= '0;
    end else if (csr_update_stage_index_write_i) begin
      stage_index_q <= csr_wdata_i[StageIndexWidth-1:0];
    end
  end

  for (genvar index = 0; index < StageWordCount; index++) begin : g_stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_data_q[index] <= '0;
      end else if (csr_update_stage_data_write_i[index]) begin
        stage_data_q[index] <= csr_wdata_i;
      end
    end
  end

  // Update queue
  update_t [ UpdateQueueDepth-1:0]               queue_entry_q;
  logic    [ UpdateQueueDepth-1:0][AgeWidth-1:0] queue_age_q;
  logic    [QueuePointerWidth-1:0]               head_q;
  logic    [QueuePointerWidth-1:0]               tail_q;
  logic                                          queue_pop;
  update_t                                       commit_entry;

  assign commit_entry.kind = commit_kind;
  assign commit_entry.index = stage_index_q;
  assign commit_entry.data = stage_data_q;

  assign queue_pop = ing_csr_update_pop_i && csr_ing_update_valid_o;

  // Level and full flag
  assign queue_full    = level_q == QueueLevelWidth'(UpdateQueueDepth);
  assign queue_changes = commit_fire != queue_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else if (queue_pop) begin
      head_q <= head_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
    end else if (commit_fire) begin
      tail_q <= tail_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (queue_changes) begin
      level_q <= commit_fire ? level_q + 1'b1 : level_q - 1'b1;
    end
  end

  for (genvar index = 0; index < UpdateQueueDepth; index++) begin : g_queue
    logic entry_push;
    assign entry_push = commit_fire && (tail_q == index);

    always_ff @(posedge clk_i) begin
      if (entry_push) begin
        queue_entry_q[index] <= commit_entry;
      end
    end

    // Age counts edges since the commit and stops once the entry may be presented
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        queue_age_q[index] <= '0;
      end else if (entry_push) begin
        queue_age_q[index] <= '0;
      end else if (queue_age_q[index] != AgeMature) begin
        queue_age_q[index] <= queue_age_q[index] + 1'b1;
      end
    end
  end

  assign csr_ing_update_valid_o = top_csr_init_done_i && (level_q != '0) &&
      (queue_age_q[head_q] == AgeMature);
  // Entries are not reset, so the kind is cleared while nothing is presented
  always_comb begin
    csr_ing_update_o = queue_entry_q[head_q];
    if (!csr_ing_update_valid_o) begin
      csr_ing_update_o.kind = UpdNone;
    end
  end

  // Updates applied
  logic [CsrDataWidth-1:0] updates_applied_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      updates_applied_q <= '0;
    end else if (queue_pop) begin
      updates_applied_q <= updates_applied_q + 1'b1;
    end
  end

  assign update_csr_level_o       = level_q;
  assign update_csr_full_o        = queue_full;
  assign update_csr_stage_index_o = stage_index_q;
  assign update_csr_stage_data_o  = stage_data_q;
  assign update_csr_applied_o     = updates_applied_q;

endmodule
