rtl/bank/fl_bank_timer.v
rtl/bank/fl_bank_machine.v
rtl/bank/fl_bank_rank.v
rtl/bank/fl_bank.v
