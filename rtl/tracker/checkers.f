rtl/tracker/mhn_tracker_table_chk.sv
