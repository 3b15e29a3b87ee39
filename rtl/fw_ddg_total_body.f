-GVARIANT=1
-F fw_ddg.f
