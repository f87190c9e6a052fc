+incdir+rtl
+define+MPF_ASAP7
-f rtl/mpf_sim.f
rtl/mpf_ram_1r1w_asap7.v
