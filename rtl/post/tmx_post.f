tmx_post.v
