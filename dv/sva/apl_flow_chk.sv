// Request flow control checker

module apl_flow_chk
  import apl_pkg::*;
#(
    parameter int CREDIT_W = $clog2(OutputFifoDepth + 1),
    parameter int COUNT_W  = $clog2(OutputFifoDepth + 1)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                s_axis_req_tready,
    input logic                m_axis_res_tvalid,
    input logic                m_axis_res_tready,
    input logic [CREDIT_W-1:0] credits,
    input logic [ COUNT_W-1:0] fifo_count
);

  // Lookups between the credit check and the output FIFO, counted at the FIFO's count register
  localparam int unsigned InFlightLimit = LookupLatency - 1;

  logic opened;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || $time == 0);

  // Note the first ready cycle after reset, which ends init
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opened <= 1'b0;
    end else if (s_axis_req_tready) begin
      opened <= 1'b1;
    end
  end

  // Keep the request port ready while the output is ready
  assert property (opened && m_axis_res_tready |-> s_axis_req_tready)
  else $error("s_axis_req_tready low while m_axis_res_tready is high");

  // Hold a result in the FIFO whenever no credit is held
  // Every credit not held belongs to a lookup in flight or a result in the FIFO, and at most
  // InFlightLimit lookups are in flight, so the FIFO holds the rest.
  assert property (credits == '0 |-> fifo_count >= COUNT_W'(OutputFifoDepth - InFlightLimit))
  else $error("no credit held with %0d results in the output FIFO", fifo_count);

  assert property (credits == '0 |-> m_axis_res_tvalid)
  else $error("no credit held and no result to leave");

  // Cover the output resuming with every credit taken
  cover_resume_exhausted :
  cover property (opened && credits == '0 && m_axis_res_tready && !$past(m_axis_res_tready));

endmodule
