rtl/snoop/mhn_snoop_pkg.sv
rtl/snoop/mhn_snoop_acks.sv
rtl/snoop/mhn_snoop.sv
