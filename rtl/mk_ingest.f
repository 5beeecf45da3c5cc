+incdir+rtl
rtl/mk_ingest.v
