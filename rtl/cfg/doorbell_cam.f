-GNUM_PORTS=2
-GAXI_DATA_W=64
-GAXI_ID_W=4
-GAXI_ADDR_W=32
-GPORT_RD_OUT=4
-GPORT_WR_OUT=4
-GDQ_W=32
-GNUM_RANKS=1
-GBG_W=1
-GBA_W=2
-GROW_W=16
-GCOL_W=10
-GRDQ_DEPTH=8
-GWB_LINES=8
-GROB_DEPTH=16
-GDEVICE_X16=1
