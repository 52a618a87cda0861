# Lag proof on top of the small configuration: one-unit jobs, 6-bit virtual time
s/^\(  localparam int unsigned WorkW = \)2;$/\11;/
s/^\(  localparam int unsigned VtimeW = \)8;$/\16;/
