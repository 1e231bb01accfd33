-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/tap/tap.f
-f rtl/ingress/ingress.f
-f rtl/fabric/fabric.f
-f rtl/root/root.f
-f rtl/array/array.f
-f rtl/scan/scan.f
-f rtl/ra/ra.f
-f rtl/node/node.f
-f rtl/repair/repair.f
-f rtl/top/top.f
