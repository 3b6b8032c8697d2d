// Idle long-prefix maintenance ports

module apl_ext_maint_idle
  import apl_pkg::*;
(
    apl_maint_if.engine anchor_way_maint  [                AnchorWays],
    apl_maint_if.engine anchor_stash_maint,
    apl_maint_if.engine ext_maint         [ExtFirstStage:ExtLastStage]
);

  // verilator lint_off UNUSEDSIGNAL
  // Nothing is requested, so the answers are folded into bits that nothing reads.
  logic [AnchorWays-1:0] way_answers;
  logic                  stash_answers;
  logic [ ExtStages-1:0] bank_answers;
  // verilator lint_on UNUSEDSIGNAL

  // Request nothing of the anchor ways
  for (genvar way = 0; way < AnchorWays; way++) begin : gen_way
    assign anchor_way_maint[way].req_valid = 1'b0;
    assign anchor_way_maint[way].req_op = MaintRead;
    assign anchor_way_maint[way].req_addr = '0;
    assign anchor_way_maint[way].req_data = '0;
    assign anchor_way_maint[way].req_tag = '0;
    assign way_answers[way] = ^{
      anchor_way_maint[way].req_ready,
      anchor_way_maint[way].rsp_valid,
      anchor_way_maint[way].rsp_op,
      anchor_way_maint[way].rsp_tag,
      anchor_way_maint[way].rsp_data,
      anchor_way_maint[way].rsp_ecc,
      anchor_way_maint[way].rsp_lane_ecc,
      anchor_way_maint[way].staged,
      anchor_way_maint[way].commit_done
    };
  end

  // Request nothing of the anchor stash
  assign anchor_stash_maint.req_valid = 1'b0;
  assign anchor_stash_maint.req_op = MaintRead;
  assign anchor_stash_maint.req_addr = '0;
  assign anchor_stash_maint.req_data = '0;
  assign anchor_stash_maint.req_tag = '0;
  assign stash_answers = ^{
    anchor_stash_maint.req_ready,
    anchor_stash_maint.rsp_valid,
    anchor_stash_maint.rsp_op,
    anchor_stash_maint.rsp_tag,
    anchor_stash_maint.rsp_data,
    anchor_stash_maint.rsp_ecc,
    anchor_stash_maint.rsp_lane_ecc,
    anchor_stash_maint.staged,
    anchor_stash_maint.commit_done
  };

  // Request nothing of the extension banks
  for (genvar stage = ExtFirstStage; stage <= ExtLastStage; stage++) begin : gen_stage
    assign ext_maint[stage].req_valid = 1'b0;
    assign ext_maint[stage].req_op = MaintRead;
    assign ext_maint[stage].req_addr = '0;
    assign ext_maint[stage].req_data = '0;
    assign ext_maint[stage].req_tag = '0;
    assign bank_answers[stage-ExtFirstStage] = ^{
      ext_maint[stage].req_ready,
      ext_maint[stage].rsp_valid,
      ext_maint[stage].rsp_op,
      ext_maint[stage].rsp_tag,
      ext_maint[stage].rsp_data,
      ext_maint[stage].rsp_ecc,
      ext_maint[stage].rsp_lane_ecc,
      ext_maint[stage].staged,
      ext_maint[stage].commit_done
    };
  end

endmodule
