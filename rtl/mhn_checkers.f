-f rtl/common/checkers.f
-f rtl/ingress/checkers.f
-f rtl/tracker/checkers.f
-f rtl/filter/checkers.f
-f rtl/backinv/checkers.f
-f rtl/snoop/checkers.f
-f rtl/databuf/checkers.f
-f rtl/memory/checkers.f
-f rtl/io/checkers.f
-f rtl/atomic/checkers.f
-f rtl/trace/checkers.f
-f rtl/regs/checkers.f
-f rtl/top/checkers.f
