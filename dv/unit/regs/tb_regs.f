rtl/rbl_regs.sv
dv/unit/regs/tb_regs.sv
