rtl/tracker/mhn_trk_pkg.sv
rtl/tracker/mhn_trk_action_arb.sv
rtl/tracker/mhn_trk_cam.sv
rtl/tracker/mhn_trk_entry.sv
rtl/tracker/mhn_trk_lookup_arb.sv
rtl/tracker/mhn_trk_retire.sv
rtl/tracker/mhn_trk_snapshot.sv
rtl/tracker/mhn_trk_actions.sv
rtl/tracker/mhn_trk_atomic.sv
rtl/tracker/mhn_trk_search.sv
rtl/tracker/mhn_trk_progress.sv
rtl/tracker/mhn_tracker_table.sv
