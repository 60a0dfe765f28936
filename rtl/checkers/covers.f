// Cover points, simulation only
mch_top_cov.sv
mch_pool_check_cov.sv
mch_subchannel_cov.sv
mch_refresh_cov.sv
mch_regs_cov.sv
mch_rs_decoder_cov.sv
mch_phy_recovery_cov.sv
