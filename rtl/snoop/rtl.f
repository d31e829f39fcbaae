rtl/snoop/mhn_snoop.sv
