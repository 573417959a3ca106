tmx_pmu.v
