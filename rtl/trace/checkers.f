rtl/trace/mhn_trace_chk.sv
