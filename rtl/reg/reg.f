rtl/reg/jj_apb_slave.sv
rtl/reg/jj_shadow_regs.sv
rtl/reg/jj_coef_access.sv
rtl/reg/jj_irq.sv
rtl/reg/jj_status_read.sv
rtl/reg/jj_regs.sv
