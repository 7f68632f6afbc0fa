`verilator_config
// Simulation settings of the top-level testbench build (not lint waivers).
// The tree cells below keep all levels of their tree in one vector; Verilator orders
// combinational logic per variable, sees each vector as a loop on itself (UNOPTFLAT) and
// iterates it, so combinational checkers bound to these cells see half-settled values.
// Splitting the vectors into bits gives an exact evaluation order.
split_var -module "fl_lzc" -var "node_cnt"
split_var -module "fl_lzc" -var "node_valid"
split_var -module "fl_wbuf_popcnt" -var "node"
split_var -module "fl_prefix_or" -var "stage"
split_var -module "fl_sched_cnt3" -var "n1"
split_var -module "fl_sched_cnt3" -var "n2"
split_var -module "fl_sched_cnt3" -var "n3"
// What the cocotb testbench reads and drives: every signal of the wrapper and the active
// history table of the scheduler (race monitor). Nothing else needs to be public.
public_flat_rw -module "fl_ddrc_tb" -var "*"
public_flat_rw -module "fl_ddrc" -var "sched_table"
// Latency measurement points of the architecture document ("Data path of a read"): the AR word
// leaving the port's AR asynchronous FIFO and the first R beat entering the R FIFO.
public_flat_rw -module "fl_axi_port_rd" -var "ar_m_valid"
public_flat_rw -module "fl_axi_port_rd" -var "ar_m_ready"
public_flat_rw -module "fl_axi_port_rd" -var "r_valid"
public_flat_rw -module "fl_axi_port_rd" -var "r_ready"
// Controller sleep (every rank in self-refresh and the controller's clocks stopped): the
// precondition of the PHY update requests that test_mut_phyupd_sleep makes while it is high.
public_flat_rw -module "fl_ddrc" -var "ctrl_sleep"
// High-water mark of the ROB's forward FIFO, kept by its bound checker: test_fwd_fifo_full
// requires that the traffic filled the FIFO.
public_flat_rw -module "fl_rob_rel_chk" -var "fwd_level_max"
// Background scrubber's read request at the arbiter, its line return, its corrected-line
// write-back request and its synchronized core reset: test_scrub_pacing times the scrub reads
// from them (ECC unit page, "Background scrubber").
public_flat_rw -module "fl_scrub" -var "rst"
public_flat_rw -module "fl_scrub" -var "rd_req_valid"
public_flat_rw -module "fl_scrub" -var "rd_req_ready"
public_flat_rw -module "fl_scrub" -var "rsp_valid"
public_flat_rw -module "fl_scrub" -var "wr_req_valid"
// Owed refresh counts of the command side, the value REF_STATUS returns: the soak's row-hit
// windows sample it every cycle, as the count stays at the postponement limit only from the
// interval's expiry to the forced REF (refresh unit page, rule 7), shorter than an APB poll.
public_flat_rw -module "fl_ddrc_cmd" -var "ref_pending_reg"
