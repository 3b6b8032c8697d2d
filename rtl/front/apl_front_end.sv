// Request front end

module apl_front_end
  import apl_pkg::*;
#(
    localparam int RANGE_INDEX_W = $clog2(RangeEntries)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Lookup requests
    input  logic                    s_axis_req_tvalid,
    output logic                    s_axis_req_tready,
    input  logic [RequestWidth-1:0] s_axis_req_tdata,

    // Pipeline control
    apl_credit_if.sink   credit,
    apl_token_if.entry   commit_token,
    apl_epoch_if.counter epoch,
    apl_entry_if.source  entry,

    // Range table writes
    input logic                                 range_write_valid,
    input apl_table_t                           range_write_table,
    input logic             [RANGE_INDEX_W-1:0] range_write_index,
    input apl_range_entry_t                     range_write_entry,

    // Range table audit reads, one entry of each table
    input  logic             [RANGE_INDEX_W-1:0] range_read_index,
    output apl_range_entry_t                     range_src_entry,
    output apl_range_entry_t                     range_dst_entry,

    // Range table swap
    output logic range_swapped,

    // ACL key
    output logic         acl_key_valid,
    output apl_acl_key_t acl_key,
    output apl_token_t   acl_token
);

  logic accept;
  apl_lookup_t entry_lookup;
  apl_token_t entry_token;
  logic [AddrWidth-1:0] entry_src_addr;
  logic [PortWidth-1:0] entry_src_port;
  logic [PortWidth-1:0] entry_dst_port;
  logic [7:0] entry_protocol;
  logic [5:0] entry_dscp;
  logic [5:0] entry_tcp_flags;
  logic entry_ingress_port;
  logic [VrfFieldWidth-1:0] entry_vrf;
  logic src_swap;
  logic dst_swap;
  logic [RangeLabels-1:0] src_labels;
  logic [RangeLabels-1:0] dst_labels;

  // Intake register and credits
  apl_intake u_intake (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (init_done),
      .s_axis_req_tvalid (s_axis_req_tvalid),
      .s_axis_req_tready (s_axis_req_tready),
      .s_axis_req_tdata  (s_axis_req_tdata),
      .release_credit    (credit.release_credit),
      .token_request     (commit_token.request && commit_token.token.valid),
      .token_table       (commit_token.token.table_id),
      .token_advance     (commit_token.token.epoch_advance),
      .token_taken       (commit_token.taken),
      .epoch_current     (epoch.current),
      .accept            (accept),
      .entry_lookup      (entry_lookup),
      .entry_token       (entry_token),
      .entry_src_addr    (entry_src_addr),
      .entry_src_port    (entry_src_port),
      .entry_dst_port    (entry_dst_port),
      .entry_protocol    (entry_protocol),
      .entry_dscp        (entry_dscp),
      .entry_tcp_flags   (entry_tcp_flags),
      .entry_ingress_port(entry_ingress_port),
      .entry_vrf         (entry_vrf)
  );

  assign entry.lookup = entry_lookup;
  assign entry.token  = entry_token;

  // Epoch stamp and counters
  apl_epoch_counter u_epoch_counter (
      .clk         (clk),
      .rst_n       (rst_n),
      .enter       (accept),
      .advance     (commit_token.taken && commit_token.token.epoch_advance),
      .retire      (epoch.retire),
      .retire_epoch(epoch.retire_epoch),
      .current     (epoch.current),
      .busy        (epoch.busy)
  );

  // Port range matchers
  assign src_swap = entry_token.valid && entry_token.table_id == TableSrcRange;
  assign dst_swap = entry_token.valid && entry_token.table_id == TableDstRange;
  assign range_swapped = src_swap || dst_swap;

  apl_range_matcher u_src_range (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(range_write_valid && range_write_table == TableSrcRange),
      .write_index(range_write_index),
      .write_entry(range_write_entry),
      .read_index (range_read_index),
      .read_entry (range_src_entry),
      .swap       (src_swap),
      .port       (entry_src_port),
      .labels     (src_labels)
  );

  apl_range_matcher u_dst_range (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(range_write_valid && range_write_table == TableDstRange),
      .write_index(range_write_index),
      .write_entry(range_write_entry),
      .read_index (range_read_index),
      .read_entry (range_dst_entry),
      .swap       (dst_swap),
      .port       (entry_dst_port),
      .labels     (dst_labels)
  );

  // ACL key
  // The range matchers compare in cycle 0 and register their labels at the end of cycle 1.
  apl_acl_key #(
      .DELAY(KeyCycle)
  ) u_acl_key (
      .clk          (clk),
      .rst_n        (rst_n),
      .lookup_valid (entry_lookup.valid),
      .token        (entry_token),
      .family       (entry_lookup.family),
      .key          (entry_lookup.key),
      .src_addr     (entry_src_addr),
      .protocol     (entry_protocol),
      .dscp         (entry_dscp),
      .tcp_flags    (entry_tcp_flags),
      .ingress_port (entry_ingress_port),
      .vrf          (entry_vrf),
      .src_labels   (src_labels),
      .dst_labels   (dst_labels),
      .acl_key_valid(acl_key_valid),
      .acl_key      (acl_key),
      .acl_token    (acl_token)
  );

endmodule
