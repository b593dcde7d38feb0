-F ../unit/time/tb_time.f
-F macros.f
