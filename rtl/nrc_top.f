-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/frontend/frontend.f
-f rtl/timing/timing.f
-f rtl/interp/interp.f
-f rtl/eq/eq.f
-f rtl/det/det.f
-f rtl/seq/seq.f
-f rtl/servo/servo.f
rtl/nrc_top.sv
