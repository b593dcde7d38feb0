-F ../unit/trk/tb.f
-F macros.f
