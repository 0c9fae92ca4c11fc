# after the floorplan: the virtual clocks of the ports follow the clock tree from here on,
# since the .odb keeps the setting
align_virtual_clocks -follow
