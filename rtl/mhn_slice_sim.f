-f rtl/mhn_slice.f
-f rtl/macros/sim.f
-f rtl/mhn_checkers.f
