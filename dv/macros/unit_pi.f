-F ../../rtl/common/hn_ram_macros.f
-F macros.f
-F ../unit/pi/tb.f
