-F ../sk_ecc.f
-GBANKS=4
-GROWS=256
