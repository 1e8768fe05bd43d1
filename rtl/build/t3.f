-F ../sk_ecc.f
-GECC_T=3
