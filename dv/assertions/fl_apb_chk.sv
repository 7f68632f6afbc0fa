// fl_apb_chk: APB4 protocol checker for the register slave of fl_ddrc, on the APB clock.
//
// Master obligations (labels m_*; a failure is a testbench bug): PENABLE only with PSEL and
// only after a setup cycle (PSEL high, PENABLE low); PSEL and PENABLE held until PREADY;
// PENABLE low after the completing cycle; PADDR, PWRITE, PPROT (and for a write PWDATA and
// PSTRB) stable from the setup cycle to the cycle with PREADY.
// Slave obligations (labels s_*): PREADY only in the access phase (PSEL and PENABLE high);
// PSLVERR only in the completing cycle of an access (PSEL, PENABLE and PREADY high).
module fl_apb_chk #(
    parameter integer ADDR_W = 12,
    parameter integer DATA_W = 32
) (
    input wire                pclk,
    input wire                rst,
    input wire                psel,
    input wire                penable,
    input wire                pwrite,
    input wire [ADDR_W-1:0]   paddr,
    input wire [DATA_W-1:0]   pwdata,
    input wire [DATA_W/8-1:0] pstrb,
    input wire [2:0]          pprot,
    input wire [DATA_W-1:0]   prdata,
    input wire                pready,
    input wire                pslverr
);

    wire in_xfer = psel && !(penable && pready);  // setup or waiting access cycle

    m_penable_psel :
    assert property (@(posedge pclk) disable iff (rst) penable |-> psel)
    else $error("fl_apb_chk: PENABLE without PSEL");
    m_penable_setup :
    assert property (@(posedge pclk) disable iff (rst) $rose(penable) |->
        $past(psel && !penable))
    else $error("fl_apb_chk: access phase without a setup cycle");
    m_penable_drop :
    assert property (@(posedge pclk) disable iff (rst) psel && penable && pready |=> !penable)
    else $error("fl_apb_chk: PENABLE not dropped after the completing cycle");
    m_psel_hold :
    assert property (@(posedge pclk) disable iff (rst) in_xfer |=> psel)
    else $error("fl_apb_chk: PSEL dropped before PREADY");
    m_enter_access :
    assert property (@(posedge pclk) disable iff (rst) psel && !penable |=> penable)
    else $error("fl_apb_chk: setup cycle not followed by the access phase");
    m_penable_hold :
    assert property (@(posedge pclk) disable iff (rst) psel && penable && !pready |=> penable)
    else $error("fl_apb_chk: PENABLE dropped before PREADY");
    m_ctrl_stable :
    assert property (@(posedge pclk) disable iff (rst) in_xfer |=>
        $stable(paddr) && $stable(pwrite) && $stable(pprot))
    else $error("fl_apb_chk: PADDR, PWRITE or PPROT changed before PREADY");
    m_wdata_stable :
    assert property (@(posedge pclk) disable iff (rst) in_xfer && pwrite |=>
        $stable(pwdata) && $stable(pstrb))
    else $error("fl_apb_chk: PWDATA or PSTRB changed during a write before PREADY");

    s_pready_access :
    assert property (@(posedge pclk) disable iff (rst) pready |-> psel && penable)
    else $error("fl_apb_chk: PREADY outside the access phase");
    s_pslverr_access :
    assert property (@(posedge pclk) disable iff (rst) pslverr |-> psel && penable && pready)
    else $error("fl_apb_chk: PSLVERR outside the completing cycle of an access");

endmodule
