rtl/filter/mhn_sf_pipeline.sv
