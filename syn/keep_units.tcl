# Units under the top keep their own module, so the cell report counts each
setattr -mod -set keep_hierarchy 1 $::env(DESIGN_NAME)/c:* %M
