# Ownership proof on top of the small configuration: block and job fields that
# dispatch only carries are cut to two bits, and one layer
s/^\(  localparam int unsigned MaxLayers = \)4;$/\11;/
s/^\(  localparam int unsigned PassW = \)6;$/\12;/
s/^\(  localparam int unsigned TileIndexW = \)16;$/\12;/
s/^\(  localparam int unsigned BlockIndexW = \)16;$/\12;/
s/^\(  localparam int unsigned BlockDimW = \)7;$/\12;/
