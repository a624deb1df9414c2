UNIT_TESTS += event_comp
event_comp_TOP := tb_event_comp_top
event_comp_FLIST := dv/unit/event_comp/event_comp.f
event_comp_CPP := dv/unit/event_comp/tb_event_comp.cpp
event_comp_ARGS := +seed=1
