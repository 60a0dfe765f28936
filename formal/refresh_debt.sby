# Debt accounting, debt bound and refresh interval of one subchannel
[tasks]
bound
lowered
interval
cover
cover_timed

[options]
timeout 2400
bound: mode prove
lowered: mode prove
interval: mode prove
cover: mode cover
cover: depth 40
cover_timed: mode cover
cover_timed: depth 100
# The solver took minutes to write each cover trace, a simulation of the
# witness writes it in seconds
vcd_sim on

[engines]
bound: abc pdr
lowered: abc pdr
interval: abc pdr
cover: smtbmc bitwuzla
cover_timed: smtbmc bitwuzla

[script]
bound: read_slang mch_pkg.sv mch_refresh.sv mch_refresh_debt_props.sv --top mch_refresh
lowered: read_slang -D REFRESH_TIMED mch_pkg.sv mch_refresh.sv mch_refresh_debt_props.sv --top mch_refresh
interval: read_slang -D REFRESH_TIMED -D REFRESH_LIMIT_FIXED mch_pkg.sv mch_refresh.sv mch_refresh_debt_props.sv --top mch_refresh
cover_timed: read_slang -D REFRESH_TIMED -D REFRESH_COUNTS_OFF mch_pkg.sv mch_refresh.sv mch_refresh_debt_props.sv --top mch_refresh
cover: read_slang mch_pkg.sv mch_refresh.sv mch_refresh_debt_props.sv --top mch_refresh
prep -top mch_refresh

[files]
../rtl/mch_pkg.sv
../rtl/mch_refresh.sv
mch_refresh_debt_props.sv
