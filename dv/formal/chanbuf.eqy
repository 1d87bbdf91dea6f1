# ============================================================================
# chanbuf.eqy : bng_chanbuf against a reference commit
# ============================================================================

# gold.f lists the reference commit's RTL and gate.f this tree's. Both are
# written by make eqy-chanbuf into the folder eqy runs in.

[gold]
read_slang -D SYNTHESIS -f gold.f --top bng_chanbuf
prep -top bng_chanbuf
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -f gate.f --top bng_chanbuf
prep -top bng_chanbuf
memory_map
opt_clean

# Ports and registers are matched by name, so each partition is the logic
# between them. The stores moved into u_llr and u_setup, and the labeler
# into u_setup.
[match *]
nodefault
gold-match *_i
gold-match *_ni
gold-match *_o
gold-match *_q
gold-match /\w+_q\[\d\]/
gold-match /(llr_q\[\d\])/ u_llr.\1
gold-match /((frozen|labels)_q\[\d\])/ u_setup.\1
gold-match /u_label\.(\w+_[io])/ u_setup.u_label.\1

# The labeler's ports are cut points too. Without them the partition of a
# stored label word held the whole labeler under two cycles of induction, and
# SAT had not finished it after four minutes. The 3,069 label bits are bound
# into one partition, because eqy would otherwise prove each bit alone.
[collect *]
bind u_label.labels_o

[strategy sat]
use sat
depth 2
timeout 300

[strategy sby]
use sby
depth 2
engine abc pdr
