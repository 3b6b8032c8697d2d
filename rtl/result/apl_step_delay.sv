// Lookup state delay

module apl_step_delay #(
    parameter type         state_t = logic,
    parameter int unsigned CYCLES  = 2,
    parameter state_t      CONTROL = '0
) (
    input  logic   clk,
    input  logic   rst_n,
    input  state_t in_state,
    output state_t out_state
);

  state_t stage_q[CYCLES];

  // Reset clears only the CONTROL bits, because every other field is qualified by them.
  always_ff @(posedge clk) begin
    stage_q[0] <= rst_n ? in_state : in_state & ~CONTROL;
    for (int i = 1; i < CYCLES; i++) begin
      stage_q[i] <= rst_n ? stage_q[i-1] : stage_q[i-1] & ~CONTROL;
    end
  end

  assign out_state = stage_q[CYCLES-1];

endmodule
