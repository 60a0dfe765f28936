# Conservation of the subchannel queues at four entries
[tasks]
prove
cover

[options]
timeout 3600
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 15
vcd_sim on

[engines]
prove: smtbmc bitwuzla
# Yices reaches every cover point in under a minute of CPU time, where
# Bitwuzla needs about 500 s and ran past 48 minutes on a loaded machine
cover: smtbmc yices

[script]
read_slang mch_pkg.sv mch_rr_pick.sv mch_queue_release.sv mch_age_matrix.sv mch_oldest_pick.sv mch_read_queue.sv mch_write_queue.sv mch_queues.sv mch_queues_conserve_props.sv mch_queues_formal.sv --top mch_queues_formal
prep -top mch_queues_formal
# The entry arrays would stay memories, whose ports the SMT flow takes for a
# loop
memory_map

[files]
../rtl/mch_pkg.sv
../rtl/mch_rr_pick.sv
../rtl/mch_queue_release.sv
../rtl/mch_age_matrix.sv
../rtl/mch_oldest_pick.sv
../rtl/mch_read_queue.sv
../rtl/mch_write_queue.sv
../rtl/mch_queues.sv
mch_queues_conserve_props.sv
mch_queues_formal.sv
