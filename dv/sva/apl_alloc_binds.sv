// Allocator and epoch unit checker binds

bind apl_buddy_allocator apl_alloc_chk #(
    .UNITS    (UNITS),
    .MIN_CLASS(MIN_CLASS),
    .MAX_ORDER(MAX_ORDER),
    .ADDR_W   (ADDR_W)
) u_alloc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_done    (init_done),
    .alloc_valid  (alloc.alloc_valid),
    .alloc_ready  (alloc.alloc_ready),
    .alloc_size   (alloc.alloc_size),
    .grant_valid  (alloc.grant_valid),
    .grant_status (alloc.grant_status),
    .grant_addr   (alloc.grant_addr),
    .free_valid   (alloc.free_valid),
    .free_ready   (alloc.free_ready),
    .free_addr    (alloc.free_addr),
    .free_size    (alloc.free_size),
    .release_valid(release_valid),
    .release_ready(release_ready),
    .release_addr (release_addr),
    .release_size (release_size),
    .release_busy (release_busy),
    .inject_valid (inject.valid),
    .inject_start (state == StateInjectRead),
    .inject_done  (inject.done),
    .error        (error)
);

bind apl_buddy_allocator apl_handshake_chk #(
    .WIDTH(apl_pkg::SizeClassWidth + 1)
) u_alloc_handshake_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(alloc.alloc_valid),
    .ready(alloc.alloc_ready),
    .data ({alloc.alloc_size, alloc.alloc_reserve})
);

bind apl_buddy_allocator apl_handshake_chk #(
    .WIDTH(ADDR_W + apl_pkg::SizeClassWidth)
) u_free_handshake_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(alloc.free_valid),
    .ready(alloc.free_ready),
    .data ({alloc.free_addr, alloc.free_size})
);

bind apl_buddy_allocator apl_handshake_chk #(
    .WIDTH(apl_pkg::BlockAddrWidth + apl_pkg::SizeClassWidth)
) u_release_handshake_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(release_valid),
    .ready(release_ready),
    .data ({release_addr, release_size})
);

bind apl_epoch_unit apl_epoch_unit_chk #(
    .DEFERRED_COUNT_W(DeferredCountWidth)
) u_epoch_unit_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .current          (epoch.current),
    .busy             (epoch.busy),
    .free_valid       (free_valid),
    .free_ready       (free_ready),
    .free_allocator   (free.allocator),
    .free_epoch       (free_epoch),
    .release_valid    (release_valid),
    .release_ready    (release_ready),
    .release_epoch    (head.epoch),
    .release_busy     (release_busy),
    .epoch_can_advance(epoch_can_advance),
    .frees_pending    (frees_pending),
    .allocator_pending(allocator_pending),
    .deferred_level   (deferred_level)
);

bind apl_epoch_unit apl_handshake_chk #(
    .WIDTH($bits(apl_pkg::apl_free_t) + apl_pkg::EpochWidth)
) u_filing_handshake_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(free_valid),
    .ready(free_ready),
    .data ({free, free_epoch})
);
