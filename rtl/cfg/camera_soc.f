-GNUM_PORTS=6
-GAXI_DATA_W=128
-GAXI_ID_W=8
-GAXI_ADDR_W=40
-GPORT_RD_OUT=16
-GPORT_WR_OUT=16
-GDQ_W=64
-GNUM_RANKS=2
-GBG_W=2
-GBA_W=2
-GROW_W=16
-GCOL_W=10
-GRDQ_DEPTH=32
-GWB_LINES=32
-GROB_DEPTH=64
-GDEVICE_X16=0
