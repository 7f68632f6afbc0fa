// camera-soc configuration: six 128-bit AXI4 ports, 64-bit DDR4 channel with an 8-bit ECC lane,
// two ranks of x8 devices (four bank groups), 32-entry queues, 64-line read reorder buffer.
// Used as: fl_ddrc #(`FL_CFG_CAMERA_SOC) u_ddrc (...);
`define FL_CFG_CAMERA_SOC \
  .NUM_PORTS(6), .AXI_DATA_W(128), .AXI_ID_W(8), .AXI_ADDR_W(40), \
  .PORT_RD_OUT(16), .PORT_WR_OUT(16), .DQ_W(64), .NUM_RANKS(2), .BG_W(2), .BA_W(2), \
  .ROW_W(16), .COL_W(10), .RDQ_DEPTH(32), .WB_LINES(32), .ROB_DEPTH(64), .DEVICE_X16(0)
