module pg_scheduler_arbiter #(
    parameter int unsigned WIDTH = 16
) (
    input  logic [WIDTH-1:0] request,
    input  logic [WIDTH-1:0] priority_mask,
    output logic [WIDTH-1:0] grant_onehot,
    output logic             grant_any
);

  logic [WIDTH-1:0] request_masked;
  logic [WIDTH-1:0] before_masked;
  logic [WIDTH-1:0] before_all;
  logic [WIDTH-1:0] first_masked;
  logic [WIDTH-1:0] first_all;

  assign request_masked = request & priority_mask;

  // prefix or of the requests below each position
  always_comb begin
    before_masked = '0;
    before_all    = '0;
    for (int i = 1; i < WIDTH; i++) begin
      before_masked[i] = before_masked[i-1] | request_masked[i-1];
      before_all[i]    = before_all[i-1] | request[i-1];
    end
  end

  assign first_masked = request_masked & ~before_masked;
  assign first_all    = request & ~before_all;
  assign grant_onehot = (|request_masked) ? first_masked : first_all;
  assign grant_any    = |request;

endmodule
