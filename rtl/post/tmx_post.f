tmx_post_elem.v
tmx_post.v
