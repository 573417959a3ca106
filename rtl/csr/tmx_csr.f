tmx_csr.v
