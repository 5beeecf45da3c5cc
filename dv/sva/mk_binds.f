dv/sva/mk_axis_out_sva.sv
dv/sva/mk_calsched_sva.sv
dv/sva/mk_farrow_est_sva.sv
dv/sva/mk_gsi_stage_sva.sv
dv/sva/mk_guard_sva.sv
dv/sva/mk_ingest_sva.sv
dv/sva/mk_nlms_sva.sv
dv/sva/mk_pbank_sva.sv
dv/sva/mk_regs_sva.sv
dv/sva/mk_top_sva.sv
