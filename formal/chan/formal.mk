# Frame announcement schedule of the channelizer

FORMAL += chan
