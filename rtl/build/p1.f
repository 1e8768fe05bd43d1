-F ../sk_ecc.f
-GPORTS=1
