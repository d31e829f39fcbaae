rtl/filter/mhn_sf_pipeline_chk.sv
rtl/filter/mhn_sf_secded_chk.sv
