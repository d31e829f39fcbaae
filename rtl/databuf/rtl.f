rtl/databuf/mhn_data_buffer.sv
