-F ../sk_ecc.f
