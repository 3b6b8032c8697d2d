// AXI4 command and completion windows

module apl_axi_command
  import apl_pkg::*;
#(
    localparam int IdWidth = 4,
    localparam int AxiAddrWidth = 16,
    localparam int AxiDataWidth = 64,
    localparam int StrobeWidth = AxiDataWidth / 8,
    localparam int CompletionCountWidth = $clog2(CompletionQueueDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Write address
    input  logic [     IdWidth-1:0] s_axi_awid,
    input  logic [AxiAddrWidth-1:0] s_axi_awaddr,
    // verilator lint_off UNUSEDSIGNAL
    // A write burst ends on wlast, so its length is not needed.
    input  logic [             7:0] s_axi_awlen,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [             2:0] s_axi_awsize,
    input  logic [             1:0] s_axi_awburst,
    input  logic                    s_axi_awvalid,
    output logic                    s_axi_awready,

    // Write data
    input  logic [AxiDataWidth-1:0] s_axi_wdata,
    input  logic [ StrobeWidth-1:0] s_axi_wstrb,
    input  logic                    s_axi_wlast,
    input  logic                    s_axi_wvalid,
    output logic                    s_axi_wready,

    // Write response
    output logic [IdWidth-1:0] s_axi_bid,
    output logic [        1:0] s_axi_bresp,
    output logic               s_axi_bvalid,
    input  logic               s_axi_bready,

    // Read address
    input  logic [     IdWidth-1:0] s_axi_arid,
    input  logic [AxiAddrWidth-1:0] s_axi_araddr,
    input  logic [             7:0] s_axi_arlen,
    input  logic [             2:0] s_axi_arsize,
    input  logic [             1:0] s_axi_arburst,
    input  logic                    s_axi_arvalid,
    output logic                    s_axi_arready,

    // Read data
    output logic [     IdWidth-1:0] s_axi_rid,
    output logic [AxiDataWidth-1:0] s_axi_rdata,
    output logic [             1:0] s_axi_rresp,
    output logic                    s_axi_rlast,
    output logic                    s_axi_rvalid,
    input  logic                    s_axi_rready,

    // Command queue push
    output logic                       push_valid,
    input  logic                       push_ready,
    output logic [DescriptorWidth-1:0] push_descriptor,

    // Completion queue head
    input  logic                                       completion_valid,
    input  apl_completion_t                            completion_record,
    input  logic            [CompletionCountWidth-1:0] completion_count,
    output logic                                       completion_pop
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [2:0] BeatSize = 3'd3;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam int BeatAddrWidth = AxiAddrWidth - 3;
  localparam int DescriptorBeats = DescriptorBytes / StrobeWidth;
  localparam int CompletionBeats = CompletionBytes / StrobeWidth;
  localparam logic [$clog2(DescriptorBeats)-1:0] PushBeat = '1;
  localparam logic [$clog2(CompletionBeats)-1:0] PopBeat = '1;

  // Write burst state
  logic                                         aw_ready;
  logic                                         aw_fire;
  logic                                         w_active;
  logic                                         w_accept;
  logic [        IdWidth-1:0]                   w_id;
  logic [  BeatAddrWidth-1:0]                   w_beat;
  logic                                         w_push_beat;
  logic                                         w_fire;
  logic                                         b_valid;
  logic                                         b_error;
  logic [DescriptorBytes-1:0][             7:0] staging;
  logic [DescriptorBytes-1:0][             7:0] merged;

  // Read burst state
  logic                                         ar_ready;
  logic                                         ar_fire;
  logic                                         r_active;
  logic                                         r_accept;
  logic [        IdWidth-1:0]                   r_id;
  logic [  BeatAddrWidth-1:0]                   r_beat;
  logic [                7:0]                   r_left;
  logic                                         r_valid;
  logic                                         r_pop_beat;
  logic                                         r_fire;
  logic                                         r_load;
  logic                                         r_empty;
  logic                                         r_settling;
  logic [CompletionBeats-1:0][AxiDataWidth-1:0] completion_beats;

  // Close every handshake while in reset
  assign s_axi_awready = aw_ready && rst_n;
  assign s_axi_wready = w_active && (!w_accept || !w_push_beat || push_ready) && rst_n;
  assign s_axi_bvalid = b_valid && rst_n;
  assign s_axi_arready = ar_ready && rst_n;
  assign s_axi_rvalid = r_valid && rst_n;

  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign w_fire = s_axi_wvalid && s_axi_wready;
  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign r_fire = s_axi_rvalid && s_axi_rready;

  // Accept write bursts one at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_ready <= 1'b0;
      w_active <= 1'b0;
      b_valid  <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_ready <= 1'b0;
        w_active <= 1'b1;
      end else if (w_fire && s_axi_wlast) begin
        w_active <= 1'b0;
        b_valid  <= 1'b1;
      end else if (s_axi_bvalid && s_axi_bready) begin
        b_valid  <= 1'b0;
        aw_ready <= 1'b1;
      end else if (!w_active && !b_valid) begin
        aw_ready <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      w_id <= s_axi_awid;
      w_beat <= s_axi_awaddr[AxiAddrWidth-1:3];
      w_accept <= s_axi_awsize == BeatSize && s_axi_awburst == BurstIncr
          && !s_axi_awaddr[AxiAddrWidth-1];
    end else if (w_fire) begin
      w_beat <= w_beat + BeatAddrWidth'(1);
    end
    if (w_fire && s_axi_wlast) b_error <= !w_accept;
  end

  assign s_axi_bid   = w_id;
  assign s_axi_bresp = b_error ? RespSlverr : RespOkay;

  // Merge the beat into the staging buffer
  assign w_push_beat = w_beat[$clog2(DescriptorBeats)-1:0] == PushBeat;

  always_comb begin
    merged = staging;
    for (int lane = 0; lane < StrobeWidth; lane++) begin
      if (s_axi_wstrb[lane]) begin
        merged[{
          w_beat[$clog2(DescriptorBeats)-1:0], $clog2(StrobeWidth)'(lane)
        }] = s_axi_wdata[8*lane+:8];
      end
    end
  end

  assign push_valid = s_axi_wvalid && w_active && w_accept && w_push_beat && rst_n;
  assign push_descriptor = merged;

  // Clear the buffer at each push, so bytes never written are zero
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staging <= '0;
    end else if (w_fire && w_accept) begin
      staging <= w_push_beat ? '0 : merged;
    end
  end

  // Accept read bursts one at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_ready <= 1'b0;
      r_active <= 1'b0;
    end else begin
      if (ar_fire) begin
        ar_ready <= 1'b0;
        r_active <= 1'b1;
      end else if (r_load && r_left == '0) begin
        ar_ready <= 1'b1;
        r_active <= 1'b0;
      end else if (!r_active) begin
        ar_ready <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      r_id <= s_axi_arid;
      r_beat <= s_axi_araddr[AxiAddrWidth-1:3];
      r_left <= s_axi_arlen;
      r_accept <= s_axi_arsize == BeatSize && s_axi_arburst == BurstIncr
          && s_axi_araddr[AxiAddrWidth-1];
    end else if (r_load) begin
      r_beat <= r_beat + BeatAddrWidth'(1);
      r_left <= r_left - 8'd1;
    end
  end

  // Load the next beat once the previous one has left
  // A beat that pops holds off the next load until its handshake, so the next beat reads the new
  // head. A record counted but not yet at the queue output also waits, to avoid a false SLVERR.
  assign r_settling = completion_count != '0 && !completion_valid;
  assign r_load = r_active && (!r_valid || (r_fire && !r_pop_beat)) && !r_settling;
  assign r_empty = !completion_valid;
  assign completion_beats = completion_record;
  assign completion_pop = r_fire && r_pop_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid    <= 1'b0;
      r_pop_beat <= 1'b0;
    end else if (r_load) begin
      r_valid    <= 1'b1;
      r_pop_beat <= r_accept && !r_empty
          && r_beat[$clog2(CompletionBeats)-1:0] == PopBeat;
    end else if (r_fire) begin
      r_valid    <= 1'b0;
      r_pop_beat <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (r_load) begin
      s_axi_rid   <= r_id;
      s_axi_rlast <= r_left == '0;
      if (r_accept && !r_empty) begin
        s_axi_rdata <= completion_beats[r_beat[$clog2(CompletionBeats)-1:0]];
        s_axi_rresp <= RespOkay;
      end else begin
        s_axi_rdata <= '0;
        s_axi_rresp <= RespSlverr;
      end
    end
  end

endmodule
