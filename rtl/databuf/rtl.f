rtl/databuf/mhn_db_pkg.sv
rtl/databuf/mhn_db_lines.sv
rtl/databuf/mhn_db_write.sv
rtl/databuf/mhn_db_read.sv
rtl/databuf/mhn_db_dat_out.sv
rtl/databuf/mhn_data_buffer.sv
