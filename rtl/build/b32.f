-F ../sk_ecc.f
-GBANKS=32
