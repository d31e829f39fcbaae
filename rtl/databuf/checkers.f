rtl/databuf/mhn_databuf_chk.sv
