// Range matcher checker

module apl_range_matcher_chk
  import apl_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             swap,
    input apl_range_entry_t shadow[RangeEntries],
    input apl_range_entry_t active[RangeEntries]
);

  // Skip the evaluation at time 0, where random initial values can fake a clock edge
  // before the testbench drives reset
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || $time == 0);

  apl_range_entry_t [RangeEntries-1:0] shadow_packed;
  apl_range_entry_t [RangeEntries-1:0] active_packed;

  // Pack the copies because Verilator takes no $past of unpacked arrays
  always_comb begin
    for (int entry = 0; entry < RangeEntries; entry++) begin
      shadow_packed[entry] = shadow[entry];
      active_packed[entry] = active[entry];
    end
  end

  // Keep writes off the active copy
  assert property (!swap |=> $stable(active_packed))
  else $error("active range table changed without a swap");

  // Copy the whole shadow on a swap
  assert property (swap |=> active_packed == $past(shadow_packed))
  else $error("active range table differs from the shadow after a swap");

endmodule
