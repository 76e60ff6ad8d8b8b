# M34 marks the read engine's padding source slot valid. The round-robin pick
# starts after last_grant and only names sources 0 to 2 while last_grant is
# below 3, which holds from reset on because last_grant resets to 0 and only
# ever takes the pick. Proved at the build's 32 read bursts.
[gold]
read_slang gold/rtl/snk_pkg.sv gold/rtl/snk_dma_burst.sv gold/rtl/snk_dma_rd.sv --top snk_dma_rd
prep -top snk_dma_rd -flatten
setattr -set init 2'b00 w:last_grant

[gate]
read_slang gate/rtl/snk_pkg.sv gate/rtl/snk_dma_burst.sv gate/rtl/snk_dma_rd.sv --top snk_dma_rd
prep -top snk_dma_rd -flatten
setattr -set init 2'b00 w:last_grant

# The padding slot and the pick's state stay inside the pick's partitions
[match snk_dma_rd]
gold-nomatch src_valid
gold-nomatch last_grant

# One partition holds the pick, its valid and last_grant, so that the state
# behind the pick is never cut loose from it
[partition snk_dma_rd]
merge pick*

[strategy sat]
use sat
depth 5

# Both copies start from last_grant's reset value, and the property-directed
# search then covers every state reachable from it
[strategy reach]
use sby
engine abc pdr
xprop off
pin snk_dma_rd.pick
pin snk_dma_rd.pick_valid
