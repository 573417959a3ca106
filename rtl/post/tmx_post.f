tmx_post_mul.v
tmx_post_round.v
tmx_post_elem.v
tmx_post_mx.v
tmx_post_cvt.v
tmx_post.v
