mch_age_matrix_chk.sv
mch_bank_tracker_chk.sv
mch_scheduler_chk.sv
mch_refresh_chk.sv
