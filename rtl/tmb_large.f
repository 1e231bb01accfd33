-f rtl/pkg_large.f
-f rtl/design.f
-f rtl/ram/ram.f
