rtl/backinv/mhn_bi_engine_chk.sv
