// Queue fill binds

// Dispatcher order queue
bind apl_dispatcher apl_queue_fill_chk #(
    .DEPTH      (OrderDepth),
    .COUNT_WIDTH($bits(order_count))
) u_order_fill_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .count     (order_count),
    .push_valid(fire),
    .waiting   (staged_valid && init_done)
);

// Dispatcher queue of its own completions
bind apl_dispatcher apl_queue_fill_chk #(
    .DEPTH      (OwnDepth),
    .COUNT_WIDTH($bits(own_count))
) u_own_fill_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .count     (own_count),
    .push_valid(fire && target == apl_pkg::EngineDispatcher),
    .waiting   (offer && target == apl_pkg::EngineDispatcher)
);

// Completion queue, with a commit waiting for its turn
bind apl_control apl_queue_fill_chk #(
    .DEPTH      (apl_pkg::CompletionQueueDepth),
    .COUNT_WIDTH($bits(completion_count))
) u_completion_fill_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .count     (completion_count),
    .push_valid(post_valid),
    .waiting   (u_commit_sequencer.head_request && !u_commit_sequencer.grant_valid)
);

// ACL rule table update queue
// A chain reports at most one relocation per move, and the mover waits for the queue to empty
// before the new rule's entry goes in, so the queue is one entry deeper than it can get.
bind apl_acl_engine_rules apl_queue_fill_chk #(
    .DEPTH      (DEPTH),
    .COUNT_WIDTH($bits(count)),
    .CAN_FILL   (1'b0)
) u_update_fill_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .count     (count),
    .push_valid(push_valid),
    .waiting   (push_valid)
);

// Result stage output FIFO
// The front end's credits stop intake before the FIFO can fill behind lookups in flight.
bind apl_result_stage apl_queue_fill_chk #(
    .DEPTH      (OutputFifoDepth),
    .COUNT_WIDTH($bits(fifo_count)),
    .CAN_FILL   (1'b0)
) u_output_fill_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .count     (fifo_count),
    .push_valid(result_valid),
    .waiting   (result_valid)
);

// Dispatcher order queue at the top level
// An update engine takes a command only when idle, so the real engines leave the order queue well
// short of full. The control unit test fills it with engine stand-ins that hold more. A parameter
// cannot name the dispatcher's depth through the hierarchy, so its 16 entries are repeated here.
bind apl_top apl_queue_fill_chk #(
    .DEPTH   (16),
    .CAN_FILL(1'b0)
) u_order_top_fill_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .count     (u_control.u_dispatcher.order_count),
    .push_valid(u_control.u_dispatcher.fire),
    .waiting   (u_control.u_dispatcher.staged_valid && u_control.u_dispatcher.init_done)
);

// Deferred-free queue at the top level
// Frees wait under at most four epochs, one freeing commit each. The sequencer files a commit's
// frees before the commit waits for the next epoch to empty, so the commit that waits adds a
// fourth epoch to the three already pending. A route command files at most 15 blocks, so without
// the extension the queue never holds more than 60 of its 64 entries. A long-prefix reduction
// back to inline files up to 31 blocks, so with the extension the queue can fill and a free then
// waits at its input.
bind apl_top apl_queue_fill_chk #(
    .DEPTH   (apl_pkg::DeferredFreeDepth),
    .CAN_FILL(apl_pkg::ExtensionPresent),
    .LIMIT   (apl_pkg::Epochs * (apl_pkg::ExtensionPresent ? 31 : 15))
) u_deferred_top_fill_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .count     (u_alloc_set.u_epoch_unit.deferred_level),
    .push_valid(u_alloc_set.u_epoch_unit.push),
    .waiting   (u_alloc_set.u_epoch_unit.free_valid)
);
