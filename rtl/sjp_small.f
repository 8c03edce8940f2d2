-F sjp.f
-GLANES=8
-GCONTEXTS=4
-GMAX_BITS=2048
