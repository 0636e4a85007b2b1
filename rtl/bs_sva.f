-f rtl/iig/sva.f
-f rtl/det/sva.f
-f rtl/nms/sva.f
-f rtl/msr/sva.f
-f rtl/adm/sva.f
-f rtl/sched/sva.f
-f rtl/sri/sva.f
-f rtl/ori/sva.f
-f rtl/desc/sva.f
-f rtl/norm/sva.f
-f rtl/engine/sva.f
-f rtl/wr/sva.f
-f rtl/regs/sva.f
-f rtl/match/sva.f
