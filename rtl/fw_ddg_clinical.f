-GVARIANT=0
-F fw_ddg.f
