rtl/backinv/mhn_bi_engine.sv
