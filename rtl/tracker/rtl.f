rtl/tracker/mhn_tracker_table.sv
