rtl/filter/mhn_sf_pkg.sv
rtl/filter/mhn_sf_plru.sv
rtl/filter/mhn_sf_decide.sv
rtl/filter/mhn_sf_update.sv
rtl/filter/mhn_sf_row_decode.sv
rtl/filter/mhn_sf_row_encode.sv
rtl/filter/mhn_sf_write_queue.sv
rtl/filter/mhn_sf_banks.sv
rtl/filter/mhn_sf_ras.sv
rtl/filter/mhn_sf_read.sv
rtl/filter/mhn_sf_write.sv
rtl/filter/mhn_sf_pipeline.sv
