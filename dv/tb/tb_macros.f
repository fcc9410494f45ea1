-f syn/ram_macros.f
-f dv/tb/tb.f
