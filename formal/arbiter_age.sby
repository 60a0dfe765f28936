# Age bound of the host arbiter at two hosts, one port and four slots
[tasks]
bound
cover

[options]
timeout 3600
bound: mode bmc
bound: depth 30
cover: mode cover
cover: depth 30

[engines]
bound: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang mch_pkg.sv mch_arb_rotate.sv mch_arb_select.sv mch_host_arbiter.sv mch_arbiter_age_props.sv mch_host_arbiter_formal.sv --top mch_host_arbiter_formal
prep -top mch_host_arbiter_formal

[files]
../rtl/mch_pkg.sv
../rtl/mch_arb_rotate.sv
../rtl/mch_arb_select.sv
../rtl/mch_host_arbiter.sv
mch_arbiter_age_props.sv
mch_host_arbiter_formal.sv
