-f rtl/mvr_top.f
-f rtl/models.f
-f dv/gate/bench.f
