-F ../sk_ecc.f
-GDATA_W=128
