rtl/trk/channel/bba_trk_channel_pkg.sv
rtl/trk/channel/bba_trk_channel_table.sv
rtl/trk/channel/bba_trk_channel_state.sv
rtl/trk/channel/bba_trk_channel_fetch.sv
rtl/trk/channel/bba_trk_channel_remainder.sv
rtl/trk/channel/bba_trk_channel_carrier.sv
rtl/trk/channel/bba_trk_channel_code.sv
rtl/trk/channel/bba_trk_channel_dump.sv
rtl/trk/channel/bba_trk_channel.sv
