// doorbell-cam configuration: two 64-bit AXI4 ports, 32-bit DDR4 channel with ECC, one rank of
// x16 devices (two bank groups), 8-entry queues, 8-line write buffer, 16-line reorder buffer.
// Used as: fl_ddrc #(`FL_CFG_DOORBELL_CAM) u_ddrc (...);
`define FL_CFG_DOORBELL_CAM \
  .NUM_PORTS(2), .AXI_DATA_W(64), .AXI_ID_W(4), .AXI_ADDR_W(32), \
  .PORT_RD_OUT(4), .PORT_WR_OUT(4), .DQ_W(32), .NUM_RANKS(1), .BG_W(1), .BA_W(2), \
  .ROW_W(16), .COL_W(10), .RDQ_DEPTH(8), .WB_LINES(8), .ROB_DEPTH(16), .DEVICE_X16(1)
