# =============================================================================
# mk_cos_lookup.mk : cosine table of mk_farrow_est for layout
# =============================================================================

export DESIGN_NAME     = mk_cos_lookup
export DESIGN_NICKNAME = mk_cos_lookup
SYN_FILE_LIST          = rtl/mk_farrow_est.f

# Unit share
PNR_UNIT               = mk_farrow_est
PNR_UNIT_CELLS         = 123955
PNR_COPIES             = 1

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
