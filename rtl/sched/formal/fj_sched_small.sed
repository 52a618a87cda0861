# Small configuration of the scheduler for the formal proofs
s/^\(  localparam int unsigned NumChannels = \)8;$/\12;/
s/^\(  localparam int unsigned ChannelW = \)3;$/\11;/
s/^\(  localparam int unsigned NumCoders = \)6;$/\12;/
s/^\(  localparam int unsigned CoderW = \)3;$/\11;/
s/^\(  localparam int unsigned NumSlots = \)24;$/\16;/
s/^\(  localparam int unsigned SlotW = \)5;$/\13;/
s/^\(  localparam int unsigned MaxJobs = \)16;$/\12;/
s/^\(  localparam int unsigned JobW = \)5;$/\12;/
s/^\(  localparam int unsigned WorkW = \)16;$/\12;/
s/^\(  localparam int unsigned AxiAddrW = \)32;$/\15;/
s/^\(  localparam int unsigned VtimeW = \)32;$/\18;/
s/^\(  localparam int unsigned RecipW = \)16;$/\14;/
s/^\(  localparam int unsigned DispatchCostShift = \)8;$/\10;/
s/^\(  localparam int unsigned BlockTagW = \)5;$/\13;/
