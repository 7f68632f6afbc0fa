// fl_wbuf_tb_bind: checkers bound in the write buffer unit testbench.
// The buffer's single-ported RAM banks carry their clocked checker. The combinational cell
// checkers (fl_lzc_chk, fl_onehot_enc_chk) are left out of this build: Verilator evaluates
// their deferred assertions while the cells' flat tree vectors are still settling (it
// iterates them as circular logic, UNOPTFLAT), and before the first reset, so they fail on
// values that are not the settled ones. The unit tests check the buffer's outcomes instead.
bind fl_ram_sp fl_ram_sp_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_chk (.*);
// The buffer's own checkers, as the top level binds them (dv/assertions/fl_queue_bind.sv): in
// this testbench the forward credit runs out, which no top-level test makes happen.
bind fl_wbuf fl_wbuf_chk #(
    .WB_LINES(WB_LINES),
    .ROB_W   (ROB_W)
) u_chk (.*);
bind fl_wbuf_data fl_wbuf_data_chk #(.WB_LINES(WB_LINES)) u_chk (.*);
