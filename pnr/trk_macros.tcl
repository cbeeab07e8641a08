# =============================================================================
# trk_macros.tcl : macro places of the tracking bank
# =============================================================================

# The macro placer's own places, but for the second record FIFO bank. The
# placer set it beside the first with the pin edges of both facing one 4.9 um
# channel, where the router left 366 violations on M4 and M5, so the bank
# sits below the first with its pins towards the open core.
place_macro -macro_name {u_code_store.u_store_ram.g_wide_macro.u_macro} -location {236.128 2.328} -orientation MX
place_macro -macro_name {u_correlator.u_dump_queue.u_ram.g_tiles.g_tile\[0\].g_narrow.u_macro} -location {69.376 106.32} -orientation R0
place_macro -macro_name {u_correlator.u_dump_queue.u_ram.g_tiles.g_tile\[1\].g_narrow.u_macro} -location {56.152 106.328} -orientation R180
place_macro -macro_name {u_correlator.u_dump_queue.u_ram.g_tiles.g_tile\[2\].g_narrow.u_macro} -location {65.985 149.808} -orientation R0
place_macro -macro_name {u_correlator.u_dump_queue.u_ram.g_tiles.g_tile\[3\].g_narrow.u_macro} -location {72.817 193.104} -orientation R0
place_macro -macro_name {u_correlator.u_dump_queue.u_ram.g_tiles.g_tile\[4\].g_narrow.u_macro} -location {59.593 193.104} -orientation MY
place_macro -macro_name {u_correlator.u_dump_queue.u_ram.g_tiles.g_tile\[5\].g_narrow.u_macro} -location {50.956 212.544} -orientation R0
place_macro -macro_name {u_correlator.u_dump_queue.u_ram.g_tiles.g_tile\[6\].g_narrow.u_macro} -location {37.732 212.544} -orientation MY
place_macro -macro_name {u_loop.u_state_ram.g_tiles.g_tile\[0\].g_narrow.u_macro} -location {2.995 131.672} -orientation R180
place_macro -macro_name {u_loop.u_state_ram.g_tiles.g_tile\[1\].g_narrow.u_macro} -location {34.868 91.496} -orientation R180
place_macro -macro_name {u_loop.u_state_ram.g_tiles.g_tile\[2\].g_narrow.u_macro} -location {24.096 91.496} -orientation R180
place_macro -macro_name {u_loop.u_state_ram.g_tiles.g_tile\[3\].g_narrow.u_macro} -location {31.356 62.456} -orientation R180
place_macro -macro_name {u_loop.u_state_ram.g_tiles.g_tile\[4\].g_narrow.u_macro} -location {42.193 42.872} -orientation R180
place_macro -macro_name {u_loop.u_state_ram.g_tiles.g_tile\[5\].g_narrow.u_macro} -location {20.338 62.456} -orientation R180
place_macro -macro_name {u_record.u_fifo.u_ram.g_banks.g_bank\[0\].g_tile\[0\].u_macro} -location {2.187 53.028} -orientation R180
place_macro -macro_name {u_record.u_fifo.u_ram.g_banks.g_bank\[1\].g_tile\[0\].u_macro} -location {2.187 91.128} -orientation R180
