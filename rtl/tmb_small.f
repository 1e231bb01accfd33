-f rtl/pkg_small.f
-f rtl/design.f
-f rtl/ram/ram.f
