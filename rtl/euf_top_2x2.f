-f rtl/euf_top.f
-GMESH_X=2
-GMESH_Y=2
-GSTG_BYTES=8192
