[tasks]
slot0 lemma
slot1 lemma
slot2 lemma
slot3 lemma
slot4 lemma
slot5 lemma
slot6 lemma
slot7 lemma
prove
cover

[options]
lemma: mode prove
lemma: depth 2
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 4
timeout 780

[engines]
smtbmc bitwuzla

[script]
slot0: read_slang -D SYNTHESIS -D FORMAL -F hnt_dll_replay_acknak.files.f --top hnt_dll_replay_acknak_fv -G Step=0
slot1: read_slang -D SYNTHESIS -D FORMAL -F hnt_dll_replay_acknak.files.f --top hnt_dll_replay_acknak_fv -G Step=1
slot2: read_slang -D SYNTHESIS -D FORMAL -F hnt_dll_replay_acknak.files.f --top hnt_dll_replay_acknak_fv -G Step=2
slot3: read_slang -D SYNTHESIS -D FORMAL -F hnt_dll_replay_acknak.files.f --top hnt_dll_replay_acknak_fv -G Step=3
slot4: read_slang -D SYNTHESIS -D FORMAL -F hnt_dll_replay_acknak.files.f --top hnt_dll_replay_acknak_fv -G Step=4
slot5: read_slang -D SYNTHESIS -D FORMAL -F hnt_dll_replay_acknak.files.f --top hnt_dll_replay_acknak_fv -G Step=5
slot6: read_slang -D SYNTHESIS -D FORMAL -F hnt_dll_replay_acknak.files.f --top hnt_dll_replay_acknak_fv -G Step=6
slot7: read_slang -D SYNTHESIS -D FORMAL -F hnt_dll_replay_acknak.files.f --top hnt_dll_replay_acknak_fv -G Step=7
prove: read_slang -D SYNTHESIS -D FORMAL -F hnt_dll_replay_acknak.files.f --top hnt_dll_replay_acknak_fv
cover: read_slang -D SYNTHESIS -D FORMAL -F hnt_dll_replay_acknak.files.f --top hnt_dll_replay_acknak_fv
prep -top hnt_dll_replay_acknak_fv

[files]
hnt_dll_replay_acknak.files.f
../rtl/dll/hnt_dll_pkg.sv
../rtl/dll/hnt_dll_replay_acknak.sv
hnt_dll_replay_acknak_fv.sv
