-F sjp.f
-GLANES=32
-GCONTEXTS=16
-GMAX_BITS=4096
