module pg_vit_acs #(
    parameter  int unsigned STATES           = 16,
    parameter  int unsigned ENDS             = 4,
    parameter  int unsigned BRANCHES         = 4,
    parameter  int unsigned METRIC_W         = 16,
    parameter  int unsigned BM_W             = 13,
    parameter  int unsigned SURVIVOR_W       = 64,
    parameter  int unsigned SYMBOL_W         = 2,
    parameter  int unsigned BRANCH_PAYLOAD_W = 1,
    parameter  int unsigned STATE_PAYLOAD_W  = 1,
    localparam int unsigned STATE_W          = $clog2(STATES),
    localparam int unsigned BRANCH_W         = $clog2(BRANCHES)
) (
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    input  logic                                                            start_load_s0,
    input  logic [    ENDS-1:0][        BRANCHES-1:0][         STATE_W-1:0] start_state_s0,
    input  logic                                                            acs_valid_s1,
    input  logic [  STATES-1:0][        METRIC_W-1:0]                       old_metric_s1,
    input  logic [    ENDS-1:0][        BRANCHES-1:0][        SYMBOL_W-1:0] symbol_s1,
    input  logic [    ENDS-1:0][        BRANCHES-1:0][            BM_W-1:0] branch_metric_s1,
    input  logic [BRANCHES-1:0]                                             branch_enable_s1,
    input  logic [    ENDS-1:0]                                             end_enable_s1,
    input  logic [    ENDS-1:0][        BRANCHES-1:0][BRANCH_PAYLOAD_W-1:0] branch_payload_s1,
    input  logic [  STATES-1:0][      SURVIVOR_W-1:0]                       old_survivor_s2,
    input  logic [  STATES-1:0][ STATE_PAYLOAD_W-1:0]                       old_state_payload_s2,
    output logic                                                            acs_valid_s3,
    output logic [    ENDS-1:0][        METRIC_W-1:0]                       new_metric_s3,
    output logic [    ENDS-1:0][      SURVIVOR_W-1:0]                       new_survivor_s3,
    output logic [    ENDS-1:0][        BRANCH_W-1:0]                       winner_s3,
    output logic [    ENDS-1:0][         STATE_W-1:0]                       winner_start_s3,
    output logic [    ENDS-1:0][BRANCH_PAYLOAD_W-1:0]                       new_branch_payload_s3,
    output logic [    ENDS-1:0][ STATE_PAYLOAD_W-1:0]                       new_state_payload_s3
);

  // a beats b when the difference, read modulo 2^METRIC_W, is positive
  function automatic logic beats(input logic [METRIC_W-1:0] a, input logic [METRIC_W-1:0] b);
    logic [METRIC_W-1:0] difference;
    difference = a - b;
    return !difference[METRIC_W-1] && (difference != '0);
  endfunction

  // start states, registered here because they select the old metric of
  // every branch and fan out too widely to come straight from a port
  logic [ENDS-1:0][BRANCHES-1:0][STATE_W-1:0] start_state_s1;

  always_ff @(posedge clk) begin
    if (start_load_s0) begin
      start_state_s1 <= start_state_s0;
    end
  end

  // candidates
  logic acs_valid_s2;
  logic [ENDS-1:0][BRANCHES-1:0][METRIC_W-1:0] candidate_s2;
  logic [ENDS-1:0][BRANCHES-1:0][STATE_W-1:0] start_state_s2;
  logic [ENDS-1:0][BRANCHES-1:0][SYMBOL_W-1:0] symbol_s2;
  logic [BRANCHES-1:0] branch_enable_s2;
  logic [ENDS-1:0] end_enable_s2;
  logic [ENDS-1:0][BRANCHES-1:0][BRANCH_PAYLOAD_W-1:0] branch_payload_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acs_valid_s2 <= 1'b0;
      acs_valid_s3 <= 1'b0;
    end else begin
      acs_valid_s2 <= acs_valid_s1;
      acs_valid_s3 <= acs_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (acs_valid_s1) begin
      for (int k = 0; k < ENDS; k++) begin
        for (int j = 0; j < BRANCHES; j++) begin
          candidate_s2[k][j] <= old_metric_s1[start_state_s1[k][j]] +
              METRIC_W'($signed(branch_metric_s1[k][j]));
        end
      end
      start_state_s2 <= start_state_s1;
      symbol_s2 <= symbol_s1;
      branch_enable_s2 <= branch_enable_s1;
      end_enable_s2 <= end_enable_s1;
      branch_payload_s2 <= branch_payload_s1;
    end
  end

  // compare and select
  logic [ENDS-1:0][BRANCH_W-1:0] winner;
  logic [ENDS-1:0][ STATE_W-1:0] winner_start;

  always_comb begin
    for (int k = 0; k < ENDS; k++) begin
      logic [BRANCHES-1:0] unbeaten;
      for (int j = 0; j < BRANCHES; j++) begin
        unbeaten[j] = branch_enable_s2[j];
        for (int other = 0; other < BRANCHES; other++) begin
          if ((other != j) && branch_enable_s2[other] && beats(
                  candidate_s2[k][other], candidate_s2[k][j]
              )) begin
            unbeaten[j] = 1'b0;
          end
        end
      end
      winner[k] = '0;
      for (int j = BRANCHES - 1; j >= 0; j--) begin
        if (unbeaten[j]) begin
          winner[k] = BRANCH_W'(j);
        end
      end
      winner_start[k] = start_state_s2[k][winner[k]];
    end
  end

  always_ff @(posedge clk) begin
    if (acs_valid_s2) begin
      for (int k = 0; k < ENDS; k++) begin
        if (end_enable_s2[k]) begin
          new_metric_s3[k] <= candidate_s2[k][winner[k]];
          new_survivor_s3[k] <= SURVIVOR_W'({
            old_survivor_s2[winner_start[k]], symbol_s2[k][winner[k]]
          });
          winner_s3[k] <= winner[k];
          winner_start_s3[k] <= winner_start[k];
          new_branch_payload_s3[k] <= branch_payload_s2[k][winner[k]];
          new_state_payload_s3[k] <= old_state_payload_s2[winner_start[k]];
        end else begin
          new_metric_s3[k] <= '0;
          new_survivor_s3[k] <= '0;
          winner_s3[k] <= '0;
          winner_start_s3[k] <= '0;
          new_branch_payload_s3[k] <= '0;
          new_state_payload_s3[k] <= '0;
        end
      end
    end
  end

endmodule
