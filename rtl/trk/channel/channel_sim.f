rtl/trk/channel/bba_trk_channel_checker.sv
rtl/trk/channel/bba_trk_channel_bind.sv
