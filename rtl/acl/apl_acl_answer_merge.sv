// ACL answer merge

module apl_acl_answer_merge
  import apl_acl_pkg::*;
#(
    parameter int unsigned INPUTS = 2
) (
    input  apl_acl_answer_t              answer_in,
    input  apl_acl_answer_t [INPUTS-1:0] answers,
    output apl_acl_answer_t              answer_out
);

  // OR in the answering input
  always_comb begin
    answer_out = answer_in;
    for (int index = 0; index < INPUTS; index++) begin
      answer_out = answer_out | (answers[index].valid ? answers[index] : '0);
    end
  end

endmodule
