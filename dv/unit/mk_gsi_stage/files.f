-f rtl/mk_gsi_stage.f
dv/sva/mk_gsi_stage_sva.sv
dv/unit/mk_gsi_stage/tb_mk_gsi_stage.sv
