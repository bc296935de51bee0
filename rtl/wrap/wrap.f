rtl/wrap/jj_reset_sync.sv
rtl/wrap/jj_bit_sync.sv
rtl/wrap/jj_align_fifo.sv
rtl/wrap/jj_coef_regs.sv
rtl/wrap/jj_update_lane.sv
rtl/wrap/jj_update_bank.sv
rtl/wrap/jj_event_count.sv
rtl/wrap/jj_window_count.sv
