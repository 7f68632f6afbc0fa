// fl_scrub_hold_chk: bound checker of the maintenance requester's hold and request handshakes
// in fl_scrub (ECC unit page, "Background scrubber"; power manager unit page, "Q-channel").
// Ports by the names of fl_scrub's ports. Scrub requests are told from training requests by
// their payload: a scrub read has ID 0, a scrub write-back is a forced read-modify-write.
// - a_hold_no_new_rd / a_hold_no_new_wr: while maint_hold is high no scrub read or write-back
//   is valid unless it was valid and not taken in the cycle before (offered before the hold);
// - a_rd_valid_kept / a_wr_valid_kept: a request that is valid and not taken stays valid with
//   the same line address in the next cycle (valid/ready handshake).
module fl_scrub_hold_chk #(
    parameter integer LADDR_W  = 34,
    parameter integer AXI_ID_W = 8
) (
    input wire                clk,
    input wire                rst,
    input wire                maint_hold,
    input wire                rd_req_valid,
    input wire                rd_req_ready,
    input wire [LADDR_W-1:0]  rd_req_laddr,
    input wire [AXI_ID_W-1:0] rd_req_id,
    input wire                wr_req_valid,
    input wire                wr_req_ready,
    input wire [LADDR_W-1:0]  wr_req_laddr,
    input wire                wr_req_rmw
);

    wire scrub_rd = rd_req_valid && (rd_req_id == {AXI_ID_W{1'b0}});
    wire scrub_wr = wr_req_valid && wr_req_rmw;

    a_hold_no_new_rd :
    assert property (@(posedge clk) disable iff (rst) !$past(rst) && maint_hold && scrub_rd
        |-> $past(rd_req_valid && !rd_req_ready))
    else $error("fl_scrub_hold_chk: scrub read of line %0h shown under maint_hold", rd_req_laddr);
    a_hold_no_new_wr :
    assert property (@(posedge clk) disable iff (rst) !$past(rst) && maint_hold && scrub_wr
        |-> $past(wr_req_valid && !wr_req_ready))
    else $error("fl_scrub_hold_chk: scrub write-back of line %0h shown under maint_hold",
                wr_req_laddr);
    a_rd_valid_kept :
    assert property (@(posedge clk) disable iff (rst) rd_req_valid && !rd_req_ready
        |=> rd_req_valid && $stable(rd_req_laddr))
    else $error("fl_scrub_hold_chk: read request dropped or changed before it was taken");
    a_wr_valid_kept :
    assert property (@(posedge clk) disable iff (rst) wr_req_valid && !wr_req_ready
        |=> wr_req_valid && $stable(wr_req_laddr))
    else $error("fl_scrub_hold_chk: write request dropped or changed before it was taken");

endmodule
