rtl/snoop/mhn_snoop_chk.sv
