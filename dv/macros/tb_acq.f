-F ../unit/acq/tb_acq.f
-F macros.f
