-GLANES=8
-GSPM_KB=128
-F tmx.f
