# One mutant against the clean RTL of its module; prove.py fills the braces
[gold]
read_slang -D SYNTHESIS --timescale 1ns/1ps {gold}
prep -flatten -top {top}
memory_map

[gate]
read_slang -D SYNTHESIS --timescale 1ns/1ps {gate}
prep -flatten -top {top}
memory_map

[strategy sat]
use sat
depth 5
