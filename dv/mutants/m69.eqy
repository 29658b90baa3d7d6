# m69 against the unchanged dot unit
[gold]
read_slang -I gold gold/erm_mod3.v gold/erm_dot4_lp.v --top erm_dot4_lp
prep -top erm_dot4_lp
flatten

[gate]
read_slang -I gate gate/erm_mod3.v gate/erm_dot4_lp.v --top erm_dot4_lp
prep -top erm_dot4_lp
flatten

[collect *]
join *

[strategy sat]
use sat
depth 5
