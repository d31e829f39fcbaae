rtl/trace/mhn_trace_pkg.sv
rtl/trace/mhn_trace_stage_pkg.sv
rtl/trace/mhn_trace_info.sv
rtl/trace/mhn_trace_capture.sv
rtl/trace/mhn_trace_stage.sv
rtl/trace/mhn_trace_control.sv
rtl/trace/mhn_trace_snapshot.sv
rtl/trace/mhn_trace_regs.sv
rtl/trace/mhn_trace.sv
