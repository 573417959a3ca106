-GLANES=2
-GSPM_KB=16
-F tmx.f
