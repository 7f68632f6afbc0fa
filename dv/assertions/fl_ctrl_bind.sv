// fl_ctrl_bind: binds the checkers of the port arbiter and the ROB free list, the control
// blocks proved by SymbiYosys besides the common cells (dv/formal). Parameters pass
// through from the bound instance; ports connect by name, the policy state and the free
// vector by their register names inside the bound module. The read admission checker is
// bound into fl_ddrc (ports by the top level's wire names; the grant's requester index and
// the per-requester ROB releases, scrubber included, from inside fl_ddrc_req, where the
// arbiter and the ROB sit); the ROB release and forward FIFO checker into
// fl_rob; the bandwidth regulator checker into fl_arb_bw (its tokens flags by their names);
// the power manager's drain checker into fl_power, the maintenance hold checker into fl_scrub.
bind fl_arb_pick fl_arb_pick_chk #(
    .N   (N),
    .PW_W(PW_W)
) u_chk (.*);
bind fl_arb fl_arb_chk #(
    .NREQ      (NREQ),
    .LADDR_W   (LADDR_W),
    .AXI_ID_W  (AXI_ID_W),
    .META_W    (META_W),
    .LINE_W    (LINE_W),
    .LINE_BYTES(LINE_BYTES),
    .ROB_W     (ROB_W)
) u_chk (.*);
bind fl_rob_alloc fl_rob_alloc_chk #(.DEPTH(DEPTH)) u_chk (.*);
bind fl_ddrc fl_rob_cap_chk #(
    .NREQ     (NREQ),
    .ROB_DEPTH(ROB_DEPTH),
    .RDQ_DEPTH(RDQ_DEPTH)
) u_rob_cap_chk (
    .a_rd_req     (u_req.a_rd_req),
    .rsp_valid    (u_req.rsp_valid),
    .rsp_line_done(u_req.rsp_line_done),
    .*
);
bind fl_rob fl_rob_rel_chk #(
    .DEPTH    (DEPTH),
    .NREQ     (NREQ),
    .FWD_LVL_W(FWD_LVL_W)
) u_rel_chk (.*);
bind fl_arb_bw fl_arb_bw_chk #(
    .NREQ      (NREQ),
    .NUM_PORTS (NUM_PORTS),
    .LINE_BYTES(LINE_BYTES)
) u_chk (.*);
// The bank machines' low-power state rule, from the command bus (fl_bank ports by name).
bind fl_bank fl_bank_lp_chk #(
    .NBANK    (NBANK),
    .BANK_W   (BANK_W),
    .NUM_RANKS(NUM_RANKS)
) u_lp_chk (.*);
// The controller quiesce's drain, from fl_power's ports and its self-refresh request register.
bind fl_power fl_power_drain_chk #(.NUM_PORTS(NUM_PORTS)) u_drain_chk (.*);
// The maintenance requester's hold and request handshakes, from fl_scrub's ports.
bind fl_scrub fl_scrub_hold_chk #(
    .LADDR_W (LADDR_W),
    .AXI_ID_W(AXI_ID_W)
) u_hold_chk (.*);
