+incdir+rtl
rtl/mk_regs.v
dv/sva/mk_regs_sva.sv
dv/unit/mk_regs/tb_mk_regs.sv
