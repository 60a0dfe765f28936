# Age bound of the host arbiter at two hosts and one port, proved at four
# slots and covered at four and eight
[tasks]
prove
cover_small
cover

[options]
prove: mode prove
prove: depth 4
prove: timeout 900
cover_small: mode cover
cover_small: depth 12
cover_small: timeout 900
cover: mode cover
cover: depth 18
cover: timeout 1800
# Traces come from a simulation of the witness, the solver took minutes to
# write them
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
~cover: read_slang mch_pkg.sv mch_arb_rotate.sv mch_arb_pick_data.sv mch_arb_select.sv mch_host_arbiter.sv mch_arbiter_age_props.sv mch_host_arbiter_formal.sv --top mch_host_arbiter_formal
cover: read_slang mch_pkg.sv mch_arb_rotate.sv mch_arb_pick_data.sv mch_arb_select.sv mch_host_arbiter.sv mch_arbiter_age_props.sv mch_host_arbiter_formal.sv --top mch_host_arbiter_formal -G SLOTS=8
prep -top mch_host_arbiter_formal

[files]
../rtl/mch_pkg.sv
../rtl/mch_arb_rotate.sv
../rtl/mch_arb_pick_data.sv
../rtl/mch_arb_select.sv
../rtl/mch_host_arbiter.sv
mch_arbiter_age_props.sv
mch_host_arbiter_formal.sv
