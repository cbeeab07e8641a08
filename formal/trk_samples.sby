# Every running channel accumulates its kept samples once and in order.
#   bmc   ingress and channel pipeline at three channels, bounded to 40 cycles

[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 40
timeout 300

[engines]
# PDR had not converged after 300 s on this harness
bmc: abc bmc3

[script]
read_slang --top bba_trk_formal_samples -G ChannelCount=3 bba_pkg.sv bba_trk_pkg.sv bba_fifo.sv bba_sine_table.sv bba_mixer.sv bba_trk_ingress.sv bba_trk_channel_pkg.sv bba_trk_channel_table.sv bba_trk_channel_state.sv bba_trk_channel_fetch.sv bba_trk_channel_remainder.sv bba_trk_channel_carrier.sv bba_trk_channel_code.sv bba_trk_channel_dump.sv bba_trk_channel.sv bba_trk_formal_samples.sv
prep -top bba_trk_formal_samples
setundef -undriven -anyseq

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
bba_trk_formal_samples.sv
