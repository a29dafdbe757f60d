# Floorplan figures of the units that hold RAM macros, by DESIGN_NAME
