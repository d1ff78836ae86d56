-F ../rtl/common/hn_ram_macros.f
-F ../rtl/hn_boot.f
