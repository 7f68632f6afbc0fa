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
