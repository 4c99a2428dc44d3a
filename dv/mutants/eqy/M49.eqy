# in_last reaches the rows only through key_last, which acts only with key_valid, and key_valid
# is still low in the one cycle in which key_last holds the reset value of in_last
# The valid and last bits of both stages stay unmatched and start at their reset values, so that
# the partition of the row key holds them. A matched valid bit would be a free input there and
# could be high in the cycle after reset. u_tiles.push_valid is the same net as in_valid.
# mel_fifo cannot be a black box, because read_slang refuses one with a type parameter.

[gold]
read_slang -D SYNTHESIS --top mel_norm_fp8 --blackboxed-module mel_ram_1r1w gold/mel_pkg.sv gold/mel_ram_1r1w.sv gold/mel_fifo.sv gold/mel_norm_fp8.sv
prep -top mel_norm_fp8
setattr -set init 1'b0 w:in_valid w:in_last w:key_valid w:key_last

[gate]
read_slang -D SYNTHESIS --top mel_norm_fp8 --blackboxed-module mel_ram_1r1w gate/mel_pkg.sv gate/mel_ram_1r1w.sv gate/mel_fifo.sv gate/mel_norm_fp8.sv
prep -top mel_norm_fp8
setattr -set init 1'b0 w:in_valid w:in_last w:key_valid w:key_last

[match *]
gold-nomatch in_valid
gate-nomatch in_valid
gold-nomatch in_last
gate-nomatch in_last
gold-nomatch key_valid
gate-nomatch key_valid
gold-nomatch key_last
gate-nomatch key_last
gold-nomatch u_tiles.push_valid
gate-nomatch u_tiles.push_valid

# one partition per bus instead of one per bit
[collect *]
group tile
group in_tile
group in_info
group key_info
group group_key
group acc_key
group tile_head
group row_head
group current
group gather
group stage_tile
group tile_bytes
group held_bytes
group flush_data
group flush_strobe
group req
group data
group open_beat
group merged
group current_line
group u_tiles.push_data
group u_tiles.pop_data
group u_rows.push_data
group u_rows.pop_data

[strategy sat]
use sat
depth 4
