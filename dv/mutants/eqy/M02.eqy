# At 16 jobs the mutant sends the answer pointer to 16 instead of 0 after job 15, and the
# search wraps any start at or above the job count, so both pick the same job.
# wait_ptr starts at its reset value in both copies, because the two pointers only agree
# on states reachable from reset.

[gold]
read_slang -D SYNTHESIS --top mel_ctx_lines gold/mel_pkg.sv gold/mel_ctx_lines.sv
prep -top mel_ctx_lines
setattr -set init 5'b00000 w:wait_ptr

[gate]
read_slang -D SYNTHESIS --top mel_ctx_lines gate/mel_pkg.sv gate/mel_ctx_lines.sv
prep -top mel_ctx_lines
setattr -set init 5'b00000 w:wait_ptr

[match *]
gold-nomatch wait_ptr
gate-nomatch wait_ptr
gold-nomatch wait_pick
gate-nomatch wait_pick
gold-nomatch wait_job
gate-nomatch wait_job

# per-line compare and pick terms go with the line state they feed
[match *]
gold-nomatch tag_hit
gate-nomatch tag_hit
gold-nomatch line_free
gate-nomatch line_free
gold-nomatch line_filling
gate-nomatch line_filling
gold-nomatch line_evictable
gate-nomatch line_evictable
gold-nomatch fault_accept_match
gate-nomatch fault_accept_match

# one partition per bus instead of one per bit
[collect *]
group rd_req
group wait_cslot
group lookup_rsp

# the partitions that hold the pointer pair need a proof from reset
[strategy pdr]
use sby
engine abc pdr
apply mel_ctx_lines.lookup_rsp_valid
apply mel_ctx_lines.lookup_rsp
noapply *

[strategy sat]
use sat
depth 2
noapply mel_ctx_lines.lookup_rsp_valid
noapply mel_ctx_lines.lookup_rsp
