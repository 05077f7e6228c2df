# Floorplan hook: the ports' virtual clock follows the unit's clock tree in every later step.
align_virtual_clocks -follow
