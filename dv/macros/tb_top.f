-F ../tb/tb.f
-F macros.f
