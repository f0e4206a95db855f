# Floorplan hook of the layout flow

# Keep the port clock at the latency of the clock tree in every later step
puts "pnr: aligning the virtual port clock with the clock tree"
align_virtual_clocks -follow
