+incdir+rtl
rtl/mk_ingest.v
dv/sva/mk_ingest_sva.sv
dv/unit/mk_ingest/tb_mk_ingest.sv
