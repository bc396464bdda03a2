# Units under gw_top keep their own module, so the cell report counts each
setattr -mod -set keep_hierarchy 1 gw_top/c:* %M
