-F ../unit/loop/loop_tb.f
-F macros.f
