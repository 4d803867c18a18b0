TOP_TB_RUNS += coherent:ber_2rc_h14 coherent:ber_3rc_h12 noncoherent:ber_2rc_h14 noncoherent:ber_3rc_h12
TOP_TB_SOURCES += $(filter-out $(TOP_TB_SOURCES),dv/model/pg_float_model.cpp)
TOP_TB_HEADERS += $(filter-out $(TOP_TB_HEADERS),dv/model/pg_float_model.h)
