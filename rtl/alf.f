-f rtl/common/common.f
-f rtl/lane/lane.f
-f rtl/ilv/ilv.f
-f rtl/engine/engine.f
-f rtl/host/host.f
-f rtl/axi/axi.f
-f rtl/sched/sched.f
-f rtl/front/front.f
-f rtl/harq/harq.f
-f rtl/out/out.f
-f rtl/enc/enc.f
-f rtl/top/top.f
