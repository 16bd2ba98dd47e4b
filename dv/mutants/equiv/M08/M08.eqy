[gold]
read_slang gold.sv --top m08_merge
prep -top m08_merge

[gate]
read_slang gate.sv --top m08_merge
prep -top m08_merge

[strategy sat]
use sat
depth 1
