# Gated clocks as clock enables
#
# Every latch-and-AND clock gate becomes a clock enable on the flops and RAM
# ports behind it, which run on the free clock, so the proofs need no
# multiclock. A second pass handles gates behind gates, and the check below
# fails the proof if anything is still clocked by a gated net.
flatten
formalff -declockgate
formalff -declockgate
opt_clean
select -assert-none r:CLK_POLARITY %x:+[CLK] r:WR_CLK_POLARITY %x:+[WR_CLK] %u w:i_clk %d t:* %d
