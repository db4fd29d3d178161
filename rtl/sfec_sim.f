-f rtl/sfec.f
-f rtl/common/common_sim.f
