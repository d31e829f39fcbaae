rtl/filter/mhn_sf_pipeline_chk.sv
