// Front end test harness

module apl_front_tb
  import apl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Request stream
    input  logic                    s_axis_req_tvalid,
    output logic                    s_axis_req_tready,
    input  logic [RequestWidth-1:0] s_axis_req_tdata,

    // Credit return
    input logic release_credit,

    // Commit token
    input  logic                    token_request,
    input  logic [TableIdWidth-1:0] token_table,
    input  logic                    token_advance,
    output logic                    token_taken,

    // Epoch state
    input  logic                  retire,
    input  logic [EpochWidth-1:0] retire_epoch,
    output logic [EpochWidth-1:0] epoch_current,
    output logic [    Epochs-1:0] epoch_busy,

    // Entry slot
    output logic                     entry_valid,
    output logic [   EpochWidth-1:0] entry_epoch,
    output logic [     TagWidth-1:0] entry_tag,
    output logic [     VrfWidth-1:0] entry_vrf,
    output logic                     entry_bad_vrf,
    output logic                     entry_family,
    output logic [    AddrWidth-1:0] entry_key,
    output logic [FlowHashWidth-1:0] entry_flow_hash,
    output logic                     entry_token_valid,
    output logic [ TableIdWidth-1:0] entry_token_table,
    output logic                     entry_token_advance,

    // Range table writes
    input logic                                range_write_valid,
    input logic [            TableIdWidth-1:0] range_write_table,
    input logic [    $clog2(RangeEntries)-1:0] range_write_index,
    input logic [$bits(apl_range_entry_t)-1:0] range_write_entry,

    // Range table swap
    output logic range_swapped,

    // ACL key
    output logic                    acl_key_valid,
    output logic [ AclKeyWidth-1:0] acl_key,
    output logic                    acl_token_valid,
    output logic [TableIdWidth-1:0] acl_token_table,
    output logic                    acl_token_advance
);

  apl_credit_if credit ();
  apl_token_if commit_token ();
  apl_epoch_if epoch ();
  apl_entry_if entry ();
  apl_acl_key_t acl_key_struct;
  apl_token_t   acl_token;

  // Drive the unit interfaces
  assign credit.release_credit = release_credit;
  assign commit_token.request = token_request;
  assign commit_token.token = '{
          valid: token_request,
          table_id: token_table,
          epoch_advance: token_advance
      };
  assign token_taken = commit_token.taken;
  assign epoch.retire = retire;
  assign epoch.retire_epoch = retire_epoch;
  assign epoch_current = epoch.current;
  assign epoch_busy = epoch.busy;

  apl_front_end u_front_end (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done),
      .s_axis_req_tvalid(s_axis_req_tvalid),
      .s_axis_req_tready(s_axis_req_tready),
      .s_axis_req_tdata (s_axis_req_tdata),
      .credit           (credit),
      .commit_token     (commit_token),
      .epoch            (epoch),
      .entry            (entry),
      .range_write_valid(range_write_valid),
      .range_write_table(range_write_table),
      .range_write_index(range_write_index),
      .range_write_entry(range_write_entry),
      .range_read_index ('0),
      .range_src_entry  (),
      .range_dst_entry  (),
      .range_swapped    (range_swapped),
      .acl_key_valid    (acl_key_valid),
      .acl_key          (acl_key_struct),
      .acl_token        (acl_token)
  );

  // Flatten the outputs
  assign entry_valid = entry.lookup.valid;
  assign entry_epoch = entry.lookup.epoch;
  assign entry_tag = entry.lookup.tag;
  assign entry_vrf = entry.lookup.vrf;
  assign entry_bad_vrf = entry.lookup.bad_vrf;
  assign entry_family = entry.lookup.family;
  assign entry_key = entry.lookup.key;
  assign entry_flow_hash = entry.lookup.flow_hash;
  assign entry_token_valid = entry.token.valid;
  assign entry_token_table = entry.token.table_id;
  assign entry_token_advance = entry.token.epoch_advance;
  assign acl_key = acl_key_struct;
  assign acl_token_valid = acl_token.valid;
  assign acl_token_table = acl_token.table_id;
  assign acl_token_advance = acl_token.epoch_advance;

endmodule
