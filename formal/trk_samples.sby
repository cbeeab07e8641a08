# Every running channel accumulates its kept samples once and in order.
#   lemmas  ingress, pipeline and run window invariants (h_*), 1-induction
#   order   the properties (a_*) and the watched sample invariants (w_*),
#           1-induction with the lemmas as assumptions
# Ingress and channel pipeline at three channels. Both tasks are unbounded.
# The carrier, code, NCO state, chip fetch and epoch remainder outputs are
# cut, since no op field that the properties read depends on them.

[tasks]
lemmas
order

[options]
mode prove
depth 1
timeout 300

[engines]
# Yices did not finish the lemmas task within 300 s
smtbmc bitwuzla

[script]
read_slang --top bba_trk_formal_samples -G ChannelCount=3 bba_pkg.sv bba_trk_pkg.sv bba_fifo.sv bba_sine_table.sv bba_mixer.sv bba_trk_ingress.sv bba_trk_channel_pkg.sv bba_trk_channel_table.sv bba_trk_channel_state.sv bba_trk_channel_fetch.sv bba_trk_channel_remainder.sv bba_trk_channel_carrier.sv bba_trk_channel_code.sv bba_trk_channel_dump.sv bba_trk_channel.sv bba_trk_formal_samples_pkg.sv bba_trk_formal_samples_helpers.sv bba_trk_formal_samples.sv
prep -top bba_trk_formal_samples
flatten
cutpoint w:u_channel.u_carrier.carrier_dump_mix_o w:u_channel.u_carrier.carrier_dump_next_o w:u_channel.u_carrier.carrier_code_aid_o w:u_channel.u_code.code_dump_negate_o w:u_channel.u_code.code_dump_word_o w:u_channel.u_state.state_remainder_epoch_o w:u_channel.u_state.state_pipe_nco_o w:u_channel.u_state.state_pipe_cfg_o w:u_channel.u_fetch.channel_store_fetch_o w:u_channel.u_fetch.fetch_state_window_o w:u_channel.u_remainder.remainder_state_channel_o w:u_channel.u_remainder.remainder_state_value_o
opt_clean
memory_map
opt_clean
setundef -undriven -anyseq
lemmas: chformal -assert -remove c:a_* c:*w_*
order: chformal -assert -assert2assume c:*h_*

[files]
../rtl/bba_pkg.sv
../rtl/trk/bba_trk_pkg.sv
../rtl/common/bba_fifo.sv
../rtl/ingress/bba_sine_table.sv
../rtl/ingress/bba_mixer.sv
../rtl/trk/ingress/bba_trk_ingress.sv
../rtl/trk/channel/bba_trk_channel_pkg.sv
../rtl/trk/channel/bba_trk_channel_table.sv
../rtl/trk/channel/bba_trk_channel_state.sv
../rtl/trk/channel/bba_trk_channel_fetch.sv
../rtl/trk/channel/bba_trk_channel_remainder.sv
../rtl/trk/channel/bba_trk_channel_carrier.sv
../rtl/trk/channel/bba_trk_channel_code.sv
../rtl/trk/channel/bba_trk_channel_dump.sv
../rtl/trk/channel/bba_trk_channel.sv
bba_trk_formal_samples_pkg.sv
bba_trk_formal_samples_helpers.sv
bba_trk_formal_samples.sv
