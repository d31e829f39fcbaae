rtl/tracker/mhn_tracker_table_chk.sv
rtl/tracker/mhn_trk_lowest_chk.sv
