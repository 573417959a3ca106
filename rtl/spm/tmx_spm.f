tmx_spm.v
