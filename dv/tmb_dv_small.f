-f rtl/pkg_small.f
-f rtl/design.f
-f dv/ram/ram.f
-f rtl/sva/sva.f
-f dv/fuse/fuse.f
